// Rotation CORDIC unit testbench, bit-exact against rotate_vectors.py

module tb_fmg_chan_rotate;

  localparam string TEST_NAME = "chan_rotate_unit";
  localparam int unsigned ANGLE_W = 20;
  localparam int unsigned TRIG_W = 18;
  localparam int unsigned MAX_ANGLES = 8192;
  localparam int unsigned WATCHDOG_CYCLES = 40_000;

  logic                      clk;
  logic                      rst_n;
  logic                      in_valid;
  logic        [ANGLE_W-1:0] in_angle;
  int                        in_side;
  logic                      out_valid;
  logic signed [ TRIG_W-1:0] out_cos;
  logic signed [ TRIG_W-1:0] out_sin;
  int                        out_side;

  int                        num_angles;
  int                        angle_list       [MAX_ANGLES];
  int                        expected_cos     [MAX_ANGLES];
  int                        expected_sin     [MAX_ANGLES];
  int                        results_seen = 0;
  int                        errors = 0;
  longint                    cycle = 0;

  fmg_chan_rotate #(
      .side_t(int)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_angle (in_angle),
      .in_side  (in_side),
      .out_valid(out_valid),
      .out_cos  (out_cos),
      .out_sin  (out_sin),
      .out_side (out_side)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  task automatic fail(string reason);
    $display("FAIL: %s %s", TEST_NAME, reason);
    $fatal(1);
  endtask

  // Results in order, one check per output
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
      if (out_valid) begin
        if (out_side != results_seen) begin
          fail($sformatf("result %0d carries side %0d", results_seen, out_side));
        end
        if (int'(out_cos) != expected_cos[results_seen] ||
            int'(out_sin) != expected_sin[results_seen]) begin
          if (errors < 10) begin
            $display("angle %0d: cos %0d sin %0d, expected %0d %0d", angle_list[results_seen],
                     out_cos, out_sin, expected_cos[results_seen], expected_sin[results_seen]);
          end
          errors++;
        end
        results_seen++;
      end
    end
  end

  initial begin
    string directory;
    int handle;
    if (!$value$plusargs("vectors=%s", directory)) directory = "build/sym/rotate";
    handle = $fopen({directory, "/rotate_vectors.txt"}, "r");
    if (handle == 0) fail("cannot open rotate_vectors.txt");
    void'($fscanf(handle, "%d", num_angles));
    if (num_angles > MAX_ANGLES) fail("too many angles");
    for (int a = 0; a < num_angles; a++) begin
      void'($fscanf(handle, "%d %d %d", angle_list[a], expected_cos[a], expected_sin[a]));
    end
    $fclose(handle);

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_angle = '0;
    in_side = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Back to back, then with random gaps
    for (int a = 0; a < num_angles; a++) begin
      @(negedge clk);
      in_valid = 1'b1;
      in_angle = ANGLE_W'(angle_list[a]);
      in_side  = a;
      if (a >= num_angles / 2 && $urandom % 3 == 0) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    while (results_seen < num_angles) @(posedge clk);
    repeat (30) @(posedge clk);

    if (errors != 0) fail($sformatf("%0d of %0d results differ", errors, num_angles));
    $display("%0d angles checked bit-exact", results_seen);
    $display("PASS: %s", TEST_NAME);
    $finish;
  end

endmodule
