// Fine-timing job queue, one entry per stream
module fmg_ft_queue
  import fmg_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    push_valid,
    input  ft_job_t push_job,
    input  logic    pop,
    output logic    pop_valid,
    output ft_job_t pop_job,
    output logic    empty,
    output logic    full
);

  localparam int unsigned DEPTH = NUM_SLOTS;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [  PTR_W:0] count_q;
  logic             pop_q;

  assign empty = count_q == '0;
  assign full  = count_q == (PTR_W + 1)'(DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      pop_q       <= 1'b0;
    end else begin
      pop_q <= pop && !empty;
      if (push_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop && !empty) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_valid && !(pop && !empty)) begin
        count_q <= count_q + 1'b1;
      end else if (!push_valid && pop && !empty) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign pop_valid = pop_q;

  fmg_ram_1r1w #(
      .WIDTH($bits(ft_job_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (pop && !empty),
      .read_address (read_ptr_q),
      .read_data    (pop_job),
      .write_enable (push_valid),
      .write_address(write_ptr_q),
      .write_data   (push_job)
  );

endmodule
