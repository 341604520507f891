// Square of a signed value from its partial products
//
// With x = -s 2^(n-1) + r, the square is r^2 - s r 2^n + s 2^(2n-2). Each
// cross product of r appears once at twice its weight, the middle term is
// inverted with its +1 folded into a constant row, and the rows go through
// one carry-save reduction and one carry-propagate add, modulo 2^(2n).
module fmg_ft_xcorr_square #(
    parameter int unsigned WIDTH = 18
) (
    input  logic signed [  WIDTH-1:0] value,
    output logic        [2*WIDTH-1:0] square
);

  localparam int unsigned LOW_W = WIDTH - 1;
  localparam int unsigned SQUARE_W = 2 * WIDTH;
  localparam int unsigned ROWS = LOW_W + 2;

  logic                              negative;
  logic [   LOW_W-1:0]               low;
  logic [   LOW_W-1:0]               middle;
  logic [    ROWS-1:0][SQUARE_W-1:0] rows;
  logic [SQUARE_W-1:0]               sum;
  logic [SQUARE_W-1:0]               carry;

  assign negative = value[WIDTH-1];
  assign low = value[LOW_W-1:0];
  assign middle = negative ? low : '0;

  // Row i: bit i alone at 2i, and its products with the bits above at i + j + 1
  always_comb begin
    for (int row = 0; row < LOW_W; row++) begin
      rows[row] = '0;
      if (low[row]) begin
        rows[row][2*row] = 1'b1;
        for (int column = row + 1; column < LOW_W; column++) begin
          rows[row][row+column+1] = low[column];
        end
      end
    end
  end

  // Minus s r 2^n as its inverse, then s 2^(2n-2) and the inverse's +1
  assign rows[LOW_W] = {~{1'b0, middle}, WIDTH'(0)};
  always_comb begin
    rows[LOW_W+1]             = '0;
    rows[LOW_W+1][SQUARE_W-2] = negative;
    rows[LOW_W+1][WIDTH]      = 1'b1;
  end

  fmg_ft_xcorr_csa #(
      .ROWS (ROWS),
      .WIDTH(SQUARE_W)
  ) u_rows (
      .rows (rows),
      .sum  (sum),
      .carry(carry)
  );

  assign square = sum + carry;

endmodule
