// Pipelined maximum over a set of keys, the lowest index winning a tie
module fmg_win_reader_select #(
    parameter int unsigned KEYS = 32,
    parameter int unsigned KEY_W = 16,
    parameter int unsigned INDEX_W = 5
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic        [   KEYS-1:0]            in_ready,
    input  logic signed [   KEYS-1:0][KEY_W-1:0] in_key,
    output logic                                 out_valid,
    output logic        [INDEX_W-1:0]            out_index
);

  // Two tree levels a stage, so 32 keys take three stages
  localparam int unsigned MID_KEYS = (KEYS + 3) / 4;
  localparam int unsigned LAST_KEYS = (MID_KEYS + 3) / 4;

  typedef struct packed {
    logic                    ready;
    logic signed [KEY_W-1:0] key;
    logic [INDEX_W-1:0]      index;
  } entry_t;

  entry_t leaf[KEYS];
  entry_t mid[MID_KEYS];
  entry_t mid_q[MID_KEYS];
  entry_t last[LAST_KEYS];
  entry_t last_q[LAST_KEYS];
  entry_t best;

  function automatic entry_t pick(entry_t low, entry_t high);
    if (low.ready && (!high.ready || low.key >= high.key)) begin
      return low;
    end
    return high;
  endfunction

  function automatic entry_t pick4(entry_t a, entry_t b, entry_t c, entry_t d);
    return pick(pick(a, b), pick(c, d));
  endfunction

  function automatic entry_t absent();
    return '{ready: 1'b0, key: '0, index: '0};
  endfunction

  // Leaves
  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      leaf[k] = '{ready: in_ready[k], key: in_key[k], index: INDEX_W'(k)};
    end
  end

  // Stage 1
  always_comb begin
    for (int m = 0; m < MID_KEYS; m++) begin
      entry_t group[4];
      for (int j = 0; j < 4; j++) begin
        group[j] = (4 * m + j < KEYS) ? leaf[4*m+j] : absent();
      end
      mid[m] = pick4(group[0], group[1], group[2], group[3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MID_KEYS; m++) begin
        mid_q[m] <= '0;
      end
    end else begin
      mid_q <= mid;
    end
  end

  // Stage 2
  always_comb begin
    for (int m = 0; m < LAST_KEYS; m++) begin
      entry_t group[4];
      for (int j = 0; j < 4; j++) begin
        group[j] = (4 * m + j < MID_KEYS) ? mid_q[4*m+j] : absent();
      end
      last[m] = pick4(group[0], group[1], group[2], group[3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < LAST_KEYS; m++) begin
        last_q[m] <= '0;
      end
    end else begin
      last_q <= last;
    end
  end

  // Stage 3
  always_comb begin
    best = last_q[0];
    for (int m = 1; m < LAST_KEYS; m++) begin
      best = pick(best, last_q[m]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_index <= '0;
    end else begin
      out_valid <= best.ready;
      out_index <= best.index;
    end
  end

endmodule
