// Two fine-timing job buffers, one filled while the other is searched
module fmg_ft_buffer
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                     write_select,
    input logic         [BUF_LANES-1:0]             write_valid,
    input logic         [BUF_LANES-1:0][WORD_W-1:0] write_word,
    input cplx16_t      [BUF_LANES-1:0]             write_clean,
    input cplx_pseudo_t [BUF_LANES-1:0]             write_pseudo,
    input side_t        [BUF_LANES-1:0]             write_side,

    input  logic                                        read_select,
    input  logic         [          1:0]                clean_read,
    input  logic         [          1:0][   WORD_W-1:0] clean_word,
    output cplx16_t      [          1:0][BUF_LANES-1:0] clean_data,
    input  logic         [          1:0]                pseudo_read,
    input  logic         [          1:0][   WORD_W-1:0] pseudo_word,
    output cplx_pseudo_t [          1:0][BUF_LANES-1:0] pseudo_data,
    input  logic                                        side_read,
    input  logic         [   WORD_W-1:0]                side_word,
    output side_t        [BUF_LANES-1:0]                side_data
);

  localparam int unsigned COPIES = 2;

  logic                                             select_q;
  cplx16_t      [1:0][   COPIES-1:0][BUF_LANES-1:0] clean_out;
  cplx_pseudo_t [1:0][   COPIES-1:0][BUF_LANES-1:0] pseudo_out;
  side_t        [1:0][BUF_LANES-1:0]                side_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= 1'b0;
    end else begin
      select_q <= read_select;
    end
  end

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar lane = 0; lane < BUF_LANES; lane++) begin : g_lane
      for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
        fmg_ram_1r1w #(
            .WIDTH($bits(cplx16_t)),
            .DEPTH(BUF_WORDS)
        ) u_clean (
            .clk          (clk),
            .read_enable  (clean_read[copy] && read_select == 1'(buffer)),
            .read_address (clean_word[copy]),
            .read_data    (clean_out[buffer][copy][lane]),
            .write_enable (write_valid[lane] && write_select == 1'(buffer)),
            .write_address(write_word[lane]),
            .write_data   (write_clean[lane])
        );

        fmg_ram_1r1w #(
            .WIDTH($bits(cplx_pseudo_t)),
            .DEPTH(BUF_WORDS)
        ) u_pseudo (
            .clk          (clk),
            .read_enable  (pseudo_read[copy] && read_select == 1'(buffer)),
            .read_address (pseudo_word[copy]),
            .read_data    (pseudo_out[buffer][copy][lane]),
            .write_enable (write_valid[lane] && write_select == 1'(buffer)),
            .write_address(write_word[lane]),
            .write_data   (write_pseudo[lane])
        );
      end

      fmg_ram_1r1w #(
          .WIDTH($bits(side_t)),
          .DEPTH(BUF_WORDS)
      ) u_side (
          .clk          (clk),
          .read_enable  (side_read && read_select == 1'(buffer)),
          .read_address (side_word),
          .read_data    (side_out[buffer][lane]),
          .write_enable (write_valid[lane] && write_select == 1'(buffer)),
          .write_address(write_word[lane]),
          .write_data   (write_side[lane])
      );
    end
  end

  assign clean_data  = clean_out[select_q];
  assign pseudo_data = pseudo_out[select_q];
  assign side_data   = side_out[select_q];

endmodule
