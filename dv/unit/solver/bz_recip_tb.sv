// Reciprocal against model vectors, one operand per cycle
`timescale 1ns / 1ps
module bz_recip_tb;
  `include "bz_defs.vh"
  `include "bz_recip.vh"

  localparam integer MAX_VEC = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rcp_in_valid = 1'b0;
  logic [BZ_FM_W-1:0] rcp_in_m = '0;
  logic [BZ_FE_W-1:0] rcp_in_e = '0;
  wire rcp_out_valid;
  wire [BZ_FM_W-1:0] rcp_out_m;
  wire [BZ_FE_W-1:0] rcp_out_e;

  logic [49:0] vec[MAX_VEC];
  int count;
  int sent;
  int checked;
  int errors;
  string dir;

  always #1 clk = ~clk;

  bz_recip dut (
      .clk(clk),
      .rst_n(rst_n),
      .rcp_in_valid(rcp_in_valid),
      .rcp_in_m(rcp_in_m),
      .rcp_in_e(rcp_in_e),
      .rcp_out_valid(rcp_out_valid),
      .rcp_out_m(rcp_out_m),
      .rcp_out_e(rcp_out_e)
  );

  // check in order of issue
  always @(posedge clk) begin
    if (rst_n && rcp_out_valid) begin
      if (checked >= count) begin
        $error("recip: output %0d beyond the vectors", checked);
        errors++;
      end else if (rcp_out_m !== vec[checked][24:8] || rcp_out_e !== vec[checked][7:0]) begin
        $error("recip %0d: m=%0d e=%0d got m=%0d e=%0d, expected m=%0d e=%0d", checked,
               vec[checked][49:33], $signed(vec[checked][32:25]), rcp_out_m, $signed(rcp_out_e),
               vec[checked][24:8], $signed(vec[checked][7:0]));
        errors++;
      end
      checked++;
    end
  end

  initial begin
    int fd;
    if (!$value$plusargs("VEC=%s", dir)) dir = "build/solver-test";
    fd = $fopen({dir, "/recip_count.txt"}, "r");
    if (fd == 0) $fatal(1, "recip: no vectors in %s", dir);
    void'($fscanf(fd, "%d", count));
    $fclose(fd);
    $readmemh({dir, "/recip.hex"}, vec);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (sent = 0; sent < count; sent++) begin
      rcp_in_valid <= 1'b1;
      rcp_in_m <= vec[sent][49:33];
      rcp_in_e <= vec[sent][32:25];
      @(posedge clk);
      // an occasional idle cycle
      if (sent % 97 == 0) begin
        rcp_in_valid <= 1'b0;
        @(posedge clk);
      end
    end
    rcp_in_valid <= 1'b0;
    repeat (BZ_RECIP_LAT + 4) @(posedge clk);
    if (checked != count) begin
      $error("recip: %0d of %0d results", checked, count);
      errors++;
    end
    if (errors != 0) $fatal(1, "recip: %0d mismatches", errors);
    $display("recip: PASS, %0d operands", count);
    $finish;
  end

endmodule
