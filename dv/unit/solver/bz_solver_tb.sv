// Solver unit testbench: model vectors driven at II 4 and with gaps,
// outputs checked bit-exact with their latency, and the factors D and L of
// every column checked against the model and against the LDL^H error bound
`timescale 1ns / 1ps
module bz_solver_tb;
  `include "bz_defs.vh"
  `include "bz_solver.vh"

  localparam integer MAX_VEC = 4096;
  localparam integer MAX_PASS = 64;
  localparam integer MAX_LAT = 160;

  // Vector layouts, low field first, as written by gen_solver_vectors.py
  localparam integer IN_G = 0;
  localparam integer IN_Z = IN_G + BZ_G_W;
  localparam integer IN_XB = IN_Z + BZ_Z_W;
  localparam integer IN_LU = IN_XB + BZ_Z_W;
  localparam integer IN_MASK = IN_LU + BZ_NUSR * BZ_LU_W;
  localparam integer IN_PT = IN_MASK + BZ_NUSR;
  localparam integer IN_FIRST = IN_PT + BZ_PT_W;
  localparam integer IN_LAST = IN_FIRST + 1;
  localparam integer IN_GAP = IN_LAST + 1;
  localparam integer IN_W = IN_GAP + 8;
  localparam integer OUT_E = 0;
  localparam integer OUT_T = OUT_E + BZ_Z_W;
  localparam integer OUT_PIV = OUT_T + BZ_NUSR * BZ_T_W;
  localparam integer OUT_W = OUT_PIV + BZ_NUSR;
  localparam integer TS_PT = BZ_NUSR * BZ_TSUM_W;
  localparam integer TS_W = TS_PT + BZ_PT_W;
  localparam integer NLOW = BZ_NUSR * (BZ_NUSR - 1) / 2;
  localparam integer LDL_D = 0;
  localparam integer LDL_L = LDL_D + BZ_NUSR * 17;
  localparam integer LDL_ADIAG = LDL_L + NLOW * BZ_CPLX_W;
  localparam integer LDL_AOFF = LDL_ADIAG + BZ_NUSR * 18;
  localparam integer LDL_BOUND = LDL_AOFF + NLOW * BZ_CPLX_W;
  localparam integer LDL_W = LDL_BOUND + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic seq_sol_valid = 1'b0;
  logic [BZ_Z_W-1:0] seq_sol_z;
  logic [BZ_Z_W-1:0] seq_sol_xb;
  logic [BZ_NUSR*BZ_LU_W-1:0] seq_sol_lu;
  logic [BZ_NUSR-1:0] seq_sol_mask;
  logic [BZ_PT_W-1:0] seq_sol_pt;
  logic seq_sol_first;
  logic seq_sol_last;
  logic [BZ_G_W-1:0] chan_g_rd_data;
  wire sol_e_valid;
  wire [BZ_Z_W-1:0] sol_e_data;
  wire [BZ_PT_W-1:0] sol_e_pt;
  wire sol_e_first;
  wire sol_e_last;
  wire sol_t_valid;
  wire [BZ_PT_W-1:0] sol_t_pt;
  wire [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;
  wire [BZ_NUSR-1:0] sol_ev_pivot;

  logic [IN_W-1:0] vin[MAX_VEC];
  logic [OUT_W-1:0] vout[MAX_VEC];
  logic [TS_W-1:0] vtsum[MAX_PASS];
  logic [LDL_W-1:0] vldl[MAX_VEC];
  longint issue_cycle[$];
  longint cycle = 0;
  int nvec;
  int npass;
  int nout = 0;
  int ntsum = 0;
  int errors = 0;
  int latency = -1;
  logic [BZ_NUSR*BZ_T_W-1:0] t_probe[$];
  logic [16:0] d_probe[BZ_NUSR][$];
  logic [NLOW*BZ_CPLX_W-1:0] l_probe[BZ_NUSR][$];
  int nbound = 0;
  real worst_ratio = 0.0;
  string dir;

  always #1 clk = ~clk;

  bz_solver dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_sol_valid(seq_sol_valid),
      .seq_sol_z(seq_sol_z),
      .seq_sol_xb(seq_sol_xb),
      .seq_sol_lu(seq_sol_lu),
      .seq_sol_mask(seq_sol_mask),
      .seq_sol_pt(seq_sol_pt),
      .seq_sol_first(seq_sol_first),
      .seq_sol_last(seq_sol_last),
      .chan_g_rd_data(chan_g_rd_data),
      .sol_e_valid(sol_e_valid),
      .sol_e_data(sol_e_data),
      .sol_e_pt(sol_e_pt),
      .sol_e_first(sol_e_first),
      .sol_e_last(sol_e_last),
      .sol_t_valid(sol_t_valid),
      .sol_t_pt(sol_t_pt),
      .sol_t_sum(sol_t_sum),
      .sol_ev_pivot(sol_ev_pivot)
  );

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && seq_sol_valid) issue_cycle.push_back(cycle);
  end

  task automatic fail(input string msg);
    $error("%s", msg);
    errors++;
  endtask

  // Garbage between subcarriers, so that nothing leans on idle inputs
  task automatic drive_idle();
    seq_sol_valid <= 1'b0;
    seq_sol_z <= {9{$urandom}};
    seq_sol_xb <= {9{$urandom}};
    seq_sol_lu <= {6{$urandom}};
    seq_sol_mask <= $urandom;
    seq_sol_pt <= $urandom;
    seq_sol_first <= $urandom;
    seq_sol_last <= $urandom;
    chan_g_rd_data <= {37{$urandom}};
  endtask

  task automatic drive_vec(input int idx);
    seq_sol_valid <= 1'b1;
    chan_g_rd_data <= vin[idx][IN_G+:BZ_G_W];
    seq_sol_z <= vin[idx][IN_Z+:BZ_Z_W];
    seq_sol_xb <= vin[idx][IN_XB+:BZ_Z_W];
    seq_sol_lu <= vin[idx][IN_LU+:BZ_NUSR*BZ_LU_W];
    seq_sol_mask <= vin[idx][IN_MASK+:BZ_NUSR];
    seq_sol_pt <= vin[idx][IN_PT+:BZ_PT_W];
    seq_sol_first <= vin[idx][IN_FIRST];
    seq_sol_last <= vin[idx][IN_LAST];
  endtask

  // t is not a port: take it where the output stage reads it
  always @(posedge clk) begin
    if (rst_n && dut.u_io.sol_valid_s) t_probe.push_back(dut.sol_t_s);
  end

  // D of column j where its pivot is clamped, and its column of L at the
  // column's output, which carries L of every column up to j
  for (genvar j = 0; j < BZ_NUSR; j++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && dut.g_col[j].u_col.col_vld[1]) d_probe[j].push_back(dut.g_col[j].u_col.col_d_s1);
      if (rst_n && dut.sol_valid_bus[j+1]) l_probe[j].push_back(dut.sol_l_bus[j+1]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !sol_e_valid && sol_ev_pivot != '0) fail("pivot event without a subcarrier");
    if (rst_n && sol_e_valid) check_out();
    if (rst_n && sol_t_valid) check_tsum();
  end

  task automatic check_out();
    logic [IN_W-1:0] in;
    logic [OUT_W-1:0] exp;
    logic [BZ_NUSR*BZ_T_W-1:0] t_got;
    logic [BZ_NUSR-1:0] keep;
    int lat;
    if (nout >= nvec) begin
      fail($sformatf("output %0d beyond the %0d subcarriers", nout, nvec));
      return;
    end
    in  = vin[nout];
    exp = vout[nout];
    lat = int'(cycle - issue_cycle.pop_front());
    if (latency < 0) latency = lat;
    if (lat != latency)
      fail($sformatf("subcarrier %0d: latency %0d, earlier %0d", nout, lat, latency));
    if (lat > MAX_LAT) fail($sformatf("subcarrier %0d: latency %0d above %0d", nout, lat, MAX_LAT));
    if (sol_e_data !== exp[OUT_E+:BZ_Z_W]) begin
      for (int u = 0; u < BZ_NUSR; u++) begin
        if (sol_e_data[36*u+:36] !== exp[OUT_E+36*u+:36]) begin
          fail($sformatf(
               "subcarrier %0d user %0d: e (%0d, %0d), expected (%0d, %0d)",
               nout,
               u,
               $signed(
                   sol_e_data[36*u+:18]
               ),
               $signed(
                   sol_e_data[36*u+18+:18]
               ),
               $signed(
                   exp[OUT_E+36*u+:18]
               ),
               $signed(
                   exp[OUT_E+36*u+18+:18]
               )
               ));
        end
      end
    end
    if (sol_ev_pivot !== exp[OUT_PIV+:BZ_NUSR]) begin
      fail($sformatf(
           "subcarrier %0d: pivot events %b, expected %b", nout, sol_ev_pivot, exp[OUT_PIV+:BZ_NUSR]
           ));
    end
    if (t_probe.size() == 0) begin
      fail($sformatf("subcarrier %0d: no gamma terms", nout));
    end else begin
      t_got = t_probe.pop_front();
      keep  = in[IN_PT+BZ_PT_ERASE_BIT] ? '0 : in[IN_MASK+:BZ_NUSR];
      for (int u = 0; u < BZ_NUSR; u++) begin
        if (!keep[u]) t_got[BZ_T_W*u+:BZ_T_W] = '0;
        if (t_got[BZ_T_W*u+:BZ_T_W] !== exp[OUT_T+BZ_T_W*u+:BZ_T_W]) begin
          fail($sformatf(
               "subcarrier %0d user %0d: t %0d, expected %0d",
               nout,
               u,
               t_got[BZ_T_W*u+:BZ_T_W],
               exp[OUT_T+BZ_T_W*u+:BZ_T_W]
               ));
        end
      end
    end
    if (sol_e_pt !== in[IN_PT+:BZ_PT_W] || sol_e_first !== in[IN_FIRST] || sol_e_last !== in[IN_LAST]) begin
      fail($sformatf(
           "subcarrier %0d: tag %h first %b last %b, expected %h %b %b",
           nout,
           sol_e_pt,
           sol_e_first,
           sol_e_last,
           in[IN_PT+:BZ_PT_W],
           in[IN_FIRST],
           in[IN_LAST]
           ));
    end
    if (sol_t_valid !== in[IN_LAST])
      fail($sformatf("subcarrier %0d: sol_t_valid %b", nout, sol_t_valid));
    check_ldl();
    nout++;
  endtask

  function automatic int lij(input int i, input int j);
    return i * (i - 1) / 2 + j;
  endfunction

  // D and L of every column against the model, then |L D L^H - A| <= 2^-9
  // max(Aii, Ajj) + 4 on the RTL's own factors, kept exact in units of 2^-24
  task automatic check_ldl();
    logic [LDL_W-1:0] exp;
    logic [16:0] d[BZ_NUSR];
    logic [NLOW*BZ_CPLX_W-1:0] lcol;
    longint l_re[BZ_NUSR][BZ_NUSR];
    longint l_im[BZ_NUSR][BZ_NUSR];
    longint a_re[BZ_NUSR][BZ_NUSR];
    longint a_im[BZ_NUSR][BZ_NUSR];
    exp = vldl[nout];
    for (int j = 0; j < BZ_NUSR; j++) begin
      if (d_probe[j].size() == 0 || l_probe[j].size() == 0) begin
        fail($sformatf("subcarrier %0d column %0d: no factors", nout, j));
        return;
      end
      d[j] = d_probe[j].pop_front();
      lcol = l_probe[j].pop_front();
      if (d[j] !== exp[LDL_D+17*j+:17])
        fail($sformatf(
             "subcarrier %0d: d[%0d] %0d, expected %0d", nout, j, d[j], exp[LDL_D+17*j+:17]));
      for (int i = j + 1; i < BZ_NUSR; i++) begin
        if (lcol[lij(
                i, j
            )*BZ_CPLX_W+:BZ_CPLX_W] !== exp[LDL_L+lij(
                i, j
            )*BZ_CPLX_W+:BZ_CPLX_W]) begin
          fail($sformatf(
               "subcarrier %0d: l[%0d][%0d] (%0d, %0d), expected (%0d, %0d)",
               nout,
               i,
               j,
               $signed(
                   lcol[lij(i, j)*BZ_CPLX_W+:18]
               ),
               $signed(
                   lcol[lij(i, j)*BZ_CPLX_W+18+:18]
               ),
               $signed(
                   exp[LDL_L+lij(i, j)*BZ_CPLX_W+:18]
               ),
               $signed(
                   exp[LDL_L+lij(i, j)*BZ_CPLX_W+18+:18]
               )
               ));
        end
        l_re[i][j] = longint'($signed(lcol[lij(i, j)*BZ_CPLX_W+:18]));
        l_im[i][j] = longint'($signed(lcol[lij(i, j)*BZ_CPLX_W+18+:18]));
      end
    end
    if (!exp[LDL_BOUND]) return;

    for (int i = 0; i < BZ_NUSR; i++) begin
      l_re[i][i] = 4096;
      l_im[i][i] = 0;
      a_re[i][i] = longint'($signed(exp[LDL_ADIAG+18*i+:18]));
      a_im[i][i] = 0;
      for (int j = 0; j < i; j++) begin
        a_re[i][j] = longint'($signed(exp[LDL_AOFF+lij(i, j)*BZ_CPLX_W+:18]));
        a_im[i][j] = longint'($signed(exp[LDL_AOFF+lij(i, j)*BZ_CPLX_W+18+:18]));
        a_re[j][i] = a_re[i][j];
        a_im[j][i] = -a_im[i][j];
      end
    end
    for (int i = 0; i < BZ_NUSR; i++) begin
      for (int j = 0; j < BZ_NUSR; j++) begin
        longint s_re = 0;
        longint s_im = 0;
        real err;
        real bound;
        // L[i][k] d[k] conj(L[j][k]) over k <= min(i, j)
        for (int k = 0; k <= i && k <= j; k++) begin
          s_re += longint'(d[k]) * (l_re[i][k] * l_re[j][k] + l_im[i][k] * l_im[j][k]);
          s_im += longint'(d[k]) * (l_im[i][k] * l_re[j][k] - l_re[i][k] * l_im[j][k]);
        end
        s_re -= a_re[i][j] <<< 24;
        s_im -= a_im[i][j] <<< 24;
        err   = $sqrt(real'(s_re) * real'(s_re) + real'(s_im) * real'(s_im)) / 16777216.0;
        bound = 2.0 ** -9 * real'((a_re[i][i] > a_re[j][j]) ? a_re[i][i] : a_re[j][j]) + 4.0;
        if (err / bound > worst_ratio) worst_ratio = err / bound;
        if (err > bound)
          fail($sformatf(
               "subcarrier %0d: |(L D L^H - A)[%0d][%0d]| = %0.3f above the bound %0.3f",
               nout,
               i,
               j,
               err,
               bound
               ));
      end
    end
    nbound++;
  endtask

  task automatic check_tsum();
    if (ntsum >= npass) begin
      fail("sum beyond the passes");
      return;
    end
    if (sol_t_pt !== vtsum[ntsum][TS_PT+:BZ_PT_W]) begin
      fail($sformatf(
           "pass %0d: sum tag %h, expected %h", ntsum, sol_t_pt, vtsum[ntsum][TS_PT+:BZ_PT_W]));
    end
    for (int u = 0; u < BZ_NUSR; u++) begin
      if (sol_t_sum[BZ_TSUM_W*u+:BZ_TSUM_W] !== vtsum[ntsum][BZ_TSUM_W*u+:BZ_TSUM_W]) begin
        fail($sformatf(
             "pass %0d user %0d: T %0d, expected %0d",
             ntsum,
             u,
             sol_t_sum[BZ_TSUM_W*u+:BZ_TSUM_W],
             vtsum[ntsum][BZ_TSUM_W*u+:BZ_TSUM_W]
             ));
      end
    end
    ntsum++;
  endtask

  initial begin
    int fd;
    if (!$value$plusargs("VEC=%s", dir)) dir = "build/solver-test";
    fd = $fopen({dir, "/sol_count.txt"}, "r");
    if (fd == 0) $fatal(1, "solver: no vectors in %s", dir);
    void'($fscanf(fd, "%d %d", nvec, npass));
    $fclose(fd);
    if (nvec > MAX_VEC || npass > MAX_PASS) $fatal(1, "solver: too many vectors");
    $readmemh({dir, "/sol_in.hex"}, vin);
    $readmemh({dir, "/sol_exp.hex"}, vout);
    $readmemh({dir, "/sol_tsum.hex"}, vtsum);
    $readmemh({dir, "/sol_ldl.hex"}, vldl);

    drive_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int i = 0; i < nvec; i++) begin
      repeat (int'(vin[i][IN_GAP+:8])) begin
        drive_idle();
        @(posedge clk);
      end
      drive_vec(i);
      @(posedge clk);
    end
    drive_idle();
    repeat (MAX_LAT + 8) @(posedge clk);

    if (nout != nvec) fail($sformatf("%0d of %0d subcarriers came out", nout, nvec));
    if (ntsum != npass) fail($sformatf("%0d of %0d pass sums came out", ntsum, npass));
    if (nbound == 0) fail("no subcarrier had the factor bound checked");
    if (errors != 0) $fatal(1, "solver: %0d errors", errors);
    $display("solver: PASS, %0d subcarriers, %0d passes, latency %0d", nvec, npass, latency);
    $display("solver: factors of %0d subcarriers within the LDL bound, worst at %0.3f of it",
             nbound, worst_ratio);
    $finish;
  end

endmodule
