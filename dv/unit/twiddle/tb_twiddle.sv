// Exhaustive twiddle generator check against the exact value.
module tb_twiddle;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 10;
  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned LATENCY = 6;
  localparam real PI = 3.14159265358979323846;

  logic                          clk;
  logic        [LOG2_POINTS-1:0] index;
  logic signed [  TWIDDLE_W-1:0] twiddle_re;
  logic signed [  TWIDDLE_W-1:0] twiddle_im;

  kfs_twiddle #(
      .LOG2_POINTS(LOG2_POINTS)
  ) dut (
      .clk       (clk),
      .index     (index),
      .twiddle_re(twiddle_re),
      .twiddle_im(twiddle_im)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // STIMULUS AND CHECK
  // Expected words {re, im} from the model, one per index
  logic [2*TWIDDLE_W-1:0] expected[POINTS];
  string expected_path;

  // Index k is presented in cycle k, so its value appears in cycle k+LATENCY.
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  real worst;

  initial begin
    errors  = 0;
    checked = 0;
    worst   = 0.0;
    index   = '0;
    if (!$value$plusargs("expected=%s", expected_path)) begin
      $display("FAIL no +expected file");
      $fatal(1);
    end
    $readmemh(expected_path, expected);
    for (cycle = 0; cycle < POINTS + LATENCY; cycle++) begin
      index = LOG2_POINTS'(cycle);
      @(posedge clk);
      #0.5;
      if (cycle + 1 >= LATENCY) begin
        automatic int unsigned k = cycle - LATENCY + 1;
        automatic real angle;
        automatic real exact_re;
        automatic real exact_im;
        automatic real error_re;
        automatic real error_im;
        if (k < POINTS) begin
          angle = 2.0 * PI * real'(k) / real'(POINTS);
          exact_re = 32768.0 * $cos(angle);
          exact_im = -32768.0 * $sin(angle);
          error_re = real'(twiddle_re) - exact_re;
          error_im = real'(twiddle_im) - exact_im;
          if (error_re < 0.0) error_re = -error_re;
          if (error_im < 0.0) error_im = -error_im;
          if (error_re > worst) worst = error_re;
          if (error_im > worst) worst = error_im;
          if (error_re > 1.0 || error_im > 1.0) begin
            if (errors < 10) begin
              $display("ERROR k=%0d got (%0d, %0d) exact (%f, %f)", k, twiddle_re, twiddle_im,
                       exact_re, exact_im);
            end
            errors++;
          end
          if ({twiddle_re, twiddle_im} !== expected[k]) begin
            if (errors < 10) begin
              $display("ERROR k=%0d got (%0d, %0d), model %h", k, twiddle_re, twiddle_im,
                       expected[k]);
            end
            errors++;
          end
          if (k == 0 && twiddle_re != 16'sd32767) begin
            $display("ERROR k=0 re=%0d, expected the clamp 32767", twiddle_re);
            errors++;
          end
          checked++;
        end
      end
    end
    if (checked != POINTS) begin
      $display("ERROR checked %0d indices, expected %0d", checked, POINTS);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS twiddle LOG2_POINTS=%0d, %0d indices, worst error %f LSB", LOG2_POINTS,
               checked, worst);
      $finish;
    end else begin
      $display("FAIL twiddle LOG2_POINTS=%0d, %0d errors", LOG2_POINTS, errors);
      $fatal(1);
    end
  end

endmodule
