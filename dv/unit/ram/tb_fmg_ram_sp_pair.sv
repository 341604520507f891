// Behavioural and macro builds of fmg_ram_sp under one random traffic
module tb_fmg_ram_sp_pair #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 256,
    parameter  bit          HOLD_READ = 1'b1,
    parameter  int unsigned KIND      = 0,
    parameter  int unsigned SEED      = 1,
    parameter  int unsigned CYCLES    = 20000,
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CHUNKS    = (WIDTH + 31) / 32
) (
    input  logic        clk,
    output logic        finished,
    output int unsigned errors
);

  import tb_fmg_ram_pkg::*;

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] address;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] model_read_data;
  logic [ WIDTH-1:0] macro_read_data;

  fmg_ram_sp #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .HOLD_READ(HOLD_READ)
  ) u_model (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (model_read_data)
  );

  fmg_ram_sp_macro #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .HOLD_READ(HOLD_READ)
  ) u_macro (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (macro_read_data)
  );

  // Random source
  logic [63:0] state;

  function automatic logic [31:0] next32();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] word;
    for (int i = 0; i < CHUNKS; i++) begin
      word[i*32+:32] = next32();
    end
    return word[WIDTH-1:0];
  endfunction

  // Reference contents and the word the last read returns
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expected;
  int unsigned expected_address;
  logic read_issued;
  logic read_seen;
  int unsigned checks;
  int unsigned checks_held;
  int unsigned reads_after_write;
  int unsigned cycle;
  string pair_path;

  initial pair_path = $sformatf("%m");

  task automatic issue(input logic do_enable, input logic do_write, input int unsigned do_address,
                       input logic [WIDTH-1:0] data);
    enable      = do_enable;
    write       = do_write;
    address     = ADDR_W'(do_address);
    write_data  = data;
    read_issued = do_enable && !do_write;
    if (read_issued) begin
      expected = shadow[do_address];
      expected_address = do_address;
      read_seen = 1'b1;
    end
    if (do_enable && do_write) begin
      shadow[do_address] = data;
    end
  endtask

  // Read data is compared after every read, and with the hold in every
  // cycle once anything was read
  task automatic check();
    if (!(read_issued || (HOLD_READ && read_seen))) return;
    checks++;
    if (!read_issued) checks_held++;
    if (model_read_data !== expected || macro_read_data !== expected) begin
      errors++;
      if (errors <= 5) begin
        $display("%m: cycle %0d address %0d expected %h model %h macro %h", cycle,
                 expected_address, expected, model_read_data, macro_read_data);
      end
    end
  endtask

  // Tiles built by each copy
  task automatic check_tiles();
    string macro_path = {pair_path, ".u_macro"};
    string model_path = {pair_path, ".u_model"};
    int want = expected_tiles(KIND, WIDTH, DEPTH);
    if (count_of_kind(
            macro_path, KIND
        ) != want || count_in_all(
            macro_path
        ) != want || count_in_all(
            model_path
        ) != 0) begin
      errors++;
      $display("%m: %0d tiles of kind %0d and %0d in all, expected %0d, behavioural copy %0d",
               count_of_kind(macro_path, KIND), KIND, count_in_all(macro_path), want, count_in_all(
               model_path));
    end
  endtask

  initial begin
    int unsigned last_write;
    int unsigned last_read;
    logic        wrote_last;
    int unsigned choice;
    int unsigned next_address;

    finished          = 1'b0;
    errors            = 0;
    checks            = 0;
    checks_held       = 0;
    reads_after_write = 0;
    read_seen         = 1'b0;
    state             = {32'h9e3779b9 ^ SEED, 32'h7f4a7c15 + SEED};
    last_write        = 0;
    last_read         = 0;
    wrote_last        = 1'b0;
    cycle             = 0;
    issue(1'b0, 1'b0, 0, '0);
    @(negedge clk);
    check_tiles();

    // Fill
    for (int unsigned a = 0; a < DEPTH; a++) begin
      issue(1'b1, 1'b1, a, random_word());
      @(negedge clk);
      cycle++;
      check();
    end

    // Random reads, writes and idle runs
    while (cycle < DEPTH + CYCLES) begin
      choice = next32() % 100;
      if (choice < 4) begin
        for (int unsigned idle = next32() % 8; idle > 0; idle--) begin
          issue(1'b0, next32() % 2 == 0, next32() % DEPTH, random_word());
          @(negedge clk);
          cycle++;
          check();
        end
        wrote_last = 1'b0;
        continue;
      end

      case (next32() % 8)
        0, 1: next_address = last_write;
        2: next_address = last_read;
        default: next_address = next32() % DEPTH;
      endcase

      if (choice < 20) begin
        issue(1'b0, 1'b0, next_address, random_word());
        wrote_last = 1'b0;
      end else if (choice < 55) begin
        issue(1'b1, 1'b1, next_address, random_word());
        last_write = next_address;
        wrote_last = 1'b1;
      end else begin
        if (wrote_last && next_address == last_write) reads_after_write++;
        issue(1'b1, 1'b0, next_address, random_word());
        last_read  = next_address;
        wrote_last = 1'b0;
      end
      @(negedge clk);
      cycle++;
      check();
    end

    // Every kind of check must have happened
    if (checks < CYCLES / 4 || reads_after_write < 100 || (HOLD_READ && checks_held < 1000)) begin
      errors++;
      $display("%m: too few checks");
    end
    $display(
        "sp  %4d x %4d hold %0d kind %2d tiles %2d: %6d checks, %5d held, %4d after write, %0d errors",
        WIDTH, DEPTH, HOLD_READ, KIND, expected_tiles(KIND, WIDTH, DEPTH), checks, checks_held,
        reads_after_write, errors);
    finished = 1'b1;
  end

endmodule
