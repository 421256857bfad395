// Self-checking test of the macro models

module kor_gl_macro_test;

  logic clk;
  logic [3:0] done;
  int checks[4];
  int errors[4];

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  kor_gl_ram_check u_ram_128x64 (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  kor_gl_ram_check #(
      .Depth(256),
      .Width(256)
  ) u_ram_256x256 (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  kor_gl_regfile_check #(
      .Depth(128),
      .Width(64)
  ) u_regfile_128x64 (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  kor_gl_regfile_check #(
      .Depth(32),
      .Width(46)
  ) u_regfile_32x46 (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  initial begin
    wait (done === '1);
    $display("fakeram7_128x64: %0d checks, %0d errors", checks[0], errors[0]);
    $display("fakeregfile_128x64: %0d checks, %0d errors", checks[1], errors[1]);
    $display("fakeregfile_32x46: %0d checks, %0d errors", checks[2], errors[2]);
    $display("fakeram7_256x256: %0d checks, %0d errors", checks[3], errors[3]);
    if (errors.sum() != 0) $fatal(1, "macro models differ from the Liberty");
    $finish;
  end

endmodule
