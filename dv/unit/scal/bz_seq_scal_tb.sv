// Scalar unit testbench: allocations, rho values and solver sums of the four
// handles, many of them in the same few cycles, with Lu, Gm, IG and B checked
// against the model when each job reports done
`timescale 1ns / 1ps
module bz_seq_scal_tb;
  `include "bz_defs.vh"

  localparam integer MAX_EV = 8192;
  localparam integer NSC = BZ_NCTX * BZ_NUSR;
  localparam integer EV_ALLOC = 0;
  localparam integer EV_RHO = 1;
  localparam integer EV_SUM = 2;

  // Event layout, low field first, as written by gen_scal_vectors.py
  localparam integer F_GAP = 0;
  localparam integer F_KIND = F_GAP + 8;
  localparam integer F_HDL = F_KIND + 2;
  localparam integer F_NCODE = F_HDL + 2;
  localparam integer F_NOISE = F_NCODE + 2;
  localparam integer F_MOD = F_NOISE + 16;
  localparam integer F_DATA = F_MOD + 2 * BZ_NUSR;
  localparam integer F_EXPA = F_DATA + BZ_NUSR * BZ_TSUM_W;
  localparam integer F_EXPB = F_EXPA + BZ_NUSR * 25;
  localparam integer F_EXPGM = F_EXPB + BZ_NUSR * 25;
  localparam integer EV_W = F_EXPGM + BZ_NUSR * BZ_GAMMA_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sc_alloc_valid = 1'b0;
  logic [BZ_HDL_W-1:0] sc_alloc_hdl;
  logic [BZ_RHO_W-1:0] sc_alloc_noise;
  logic [BZ_NCTX*2-1:0] sc_ctx_ncode;
  logic [BZ_NCTX*2*BZ_NUSR-1:0] sc_ctx_mod;
  logic [BZ_NCTX*BZ_RHO_W-1:0] sc_ctx_noise;
  logic sol_t_valid = 1'b0;
  logic [BZ_PT_W-1:0] sol_t_pt;
  logic [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;
  logic dm_rho_valid = 1'b0;
  logic [BZ_HDL_W-1:0] dm_rho_hdl;
  logic [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;
  wire [NSC*BZ_LU_W-1:0] sc_lu;
  wire [NSC*BZ_F_W-1:0] sc_ig;
  wire [NSC*BZ_F_W-1:0] sc_b;
  wire [NSC*BZ_GAMMA_W-1:0] sc_gm;
  wire [NSC*BZ_RHO_W-1:0] sc_rho;
  wire sc_lu_done;
  wire [BZ_HDL_W-1:0] sc_lu_done_hdl;
  wire sc_gm_done;
  wire [BZ_HDL_W-1:0] sc_gm_done_hdl;

  logic [EV_W-1:0] ev[MAX_EV];
  longint ev_cycle[MAX_EV];
  longint cycle = 0;
  int nev;
  int next_ev = 0;
  int errors = 0;
  int n_sum = 0;
  int n_lu = 0;
  int n_alloc = 0;
  string dir;

  // One outstanding job of each kind per handle
  logic gm_pend[BZ_NCTX];
  logic lu_pend[BZ_NCTX];
  logic [EV_W-1:0] gm_exp[BZ_NCTX];
  logic [EV_W-1:0] lu_exp[BZ_NCTX];
  logic gm_check = 1'b0;
  logic lu_check = 1'b0;
  logic alloc_check = 1'b0;
  logic [BZ_HDL_W-1:0] gm_check_hdl;
  logic [BZ_HDL_W-1:0] lu_check_hdl;
  logic [BZ_HDL_W-1:0] alloc_check_hdl;
  logic [BZ_RHO_W-1:0] alloc_check_noise;

  always #1 clk = ~clk;

  bz_seq_scal dut (
      .clk(clk),
      .rst_n(rst_n),
      .sc_alloc_valid(sc_alloc_valid),
      .sc_alloc_hdl(sc_alloc_hdl),
      .sc_alloc_noise(sc_alloc_noise),
      .sc_ctx_ncode(sc_ctx_ncode),
      .sc_ctx_mod(sc_ctx_mod),
      .sc_ctx_noise(sc_ctx_noise),
      .sol_t_valid(sol_t_valid),
      .sol_t_pt(sol_t_pt),
      .sol_t_sum(sol_t_sum),
      .dm_rho_valid(dm_rho_valid),
      .dm_rho_hdl(dm_rho_hdl),
      .dm_rho(dm_rho),
      .sc_lu(sc_lu),
      .sc_ig(sc_ig),
      .sc_b(sc_b),
      .sc_gm(sc_gm),
      .sc_rho(sc_rho),
      .sc_lu_done(sc_lu_done),
      .sc_lu_done_hdl(sc_lu_done_hdl),
      .sc_gm_done(sc_gm_done),
      .sc_gm_done_hdl(sc_gm_done_hdl)
  );

  task automatic fail(input string msg);
    $error("%s", msg);
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Events: every valid drops after one cycle, and the events due in this
  // cycle raise theirs again. The context registers of bz_seq are set at
  // the allocation.
  always @(posedge clk) begin
    if (rst_n) begin
      sc_alloc_valid <= 1'b0;
      sol_t_valid <= 1'b0;
      dm_rho_valid <= 1'b0;
      sol_t_pt <= $urandom;
      sol_t_sum <= {7{$urandom}};
      dm_rho_hdl <= $urandom;
      dm_rho <= {4{$urandom}};
      sc_alloc_hdl <= $urandom;
      sc_alloc_noise <= $urandom;
      while (next_ev < nev && ev_cycle[next_ev] == cycle + 1) begin
        apply(next_ev);
        next_ev++;
      end
    end
  end

  task automatic apply(input int idx);
    logic [EV_W-1:0] e;
    int h;
    e = ev[idx];
    h = int'(e[F_HDL+:2]);
    case (int'(e[F_KIND+:2]))
      EV_ALLOC: begin
        sc_alloc_valid <= 1'b1;
        sc_alloc_hdl <= e[F_HDL+:2];
        sc_alloc_noise <= e[F_NOISE+:16];
        sc_ctx_ncode[2*h+:2] <= e[F_NCODE+:2];
        sc_ctx_mod[2*BZ_NUSR*h+:2*BZ_NUSR] <= e[F_MOD+:2*BZ_NUSR];
        sc_ctx_noise[BZ_RHO_W*h+:BZ_RHO_W] <= e[F_NOISE+:16];
        if (gm_pend[h] || lu_pend[h]) fail($sformatf("event %0d: handle %0d still busy", idx, h));
      end
      EV_RHO: begin
        dm_rho_valid <= 1'b1;
        dm_rho_hdl <= e[F_HDL+:2];
        dm_rho <= e[F_DATA+:BZ_NUSR*BZ_RHO_W];
        if (lu_pend[h]) fail($sformatf("event %0d: Lu of handle %0d still outstanding", idx, h));
        lu_pend[h] = 1'b1;
        lu_exp[h]  = e;
      end
      default: begin
        sol_t_valid <= 1'b1;
        sol_t_pt <= {3'($urandom_range(0, 7)), e[F_NCODE+:2], e[F_HDL+:2]};
        sol_t_sum <= e[F_DATA+:BZ_NUSR*BZ_TSUM_W];
        if (gm_pend[h])
          fail($sformatf("event %0d: IG and B of handle %0d still outstanding", idx, h));
        gm_pend[h] = 1'b1;
        gm_exp[h]  = e;
      end
    endcase
  endtask

  // Done pulses name a handle with a job outstanding, and the scalars are in
  // the registers from the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      gm_check <= 1'b0;
      lu_check <= 1'b0;
      alloc_check <= sc_alloc_valid;
      alloc_check_hdl <= sc_alloc_hdl;
      alloc_check_noise <= sc_alloc_noise;
      if (sc_gm_done) begin
        if (!gm_pend[sc_gm_done_hdl])
          fail($sformatf("IG and B done for handle %0d without its sums", sc_gm_done_hdl));
        gm_check <= 1'b1;
        gm_check_hdl <= sc_gm_done_hdl;
      end
      if (sc_lu_done) begin
        if (!lu_pend[sc_lu_done_hdl])
          fail($sformatf("Lu done for handle %0d without its rho", sc_lu_done_hdl));
        lu_check <= 1'b1;
        lu_check_hdl <= sc_lu_done_hdl;
      end
      if (gm_check) check_gm(int'(gm_check_hdl));
      if (lu_check) check_lu(int'(lu_check_hdl));
      if (alloc_check) check_alloc();
    end
  end

  task automatic check_gm(input int h);
    logic [EV_W-1:0] e;
    e = gm_exp[h];
    for (int u = 0; u < BZ_NUSR; u++) begin
      int i;
      i = h * BZ_NUSR + u;
      if (sc_gm[i*BZ_GAMMA_W+:BZ_GAMMA_W] !== e[F_EXPGM+u*BZ_GAMMA_W+:BZ_GAMMA_W])
        fail($sformatf(
             "handle %0d user %0d: Gm %0d, expected %0d",
             h,
             u,
             sc_gm[i*BZ_GAMMA_W+:BZ_GAMMA_W],
             e[F_EXPGM+u*BZ_GAMMA_W+:BZ_GAMMA_W]
             ));
      if (sc_ig[i*BZ_F_W+:BZ_F_W] !== e[F_EXPA+u*25+:25])
        fail($sformatf(
             "handle %0d user %0d: IG %h, expected %h",
             h,
             u,
             sc_ig[i*BZ_F_W+:BZ_F_W],
             e[F_EXPA+u*25+:25]
             ));
      if (sc_b[i*BZ_F_W+:BZ_F_W] !== e[F_EXPB+u*25+:25])
        fail($sformatf(
             "handle %0d user %0d: B %h, expected %h",
             h,
             u,
             sc_b[i*BZ_F_W+:BZ_F_W],
             e[F_EXPB+u*25+:25]
             ));
    end
    gm_pend[h] = 1'b0;
    n_sum++;
  endtask

  task automatic check_lu(input int h);
    logic [EV_W-1:0] e;
    e = lu_exp[h];
    for (int u = 0; u < BZ_NUSR; u++) begin
      int i;
      i = h * BZ_NUSR + u;
      if (sc_lu[i*BZ_LU_W+:BZ_LU_W] !== e[F_EXPA+u*25+:BZ_LU_W])
        fail($sformatf(
             "handle %0d user %0d: Lu %0d, expected %0d",
             h,
             u,
             sc_lu[i*BZ_LU_W+:BZ_LU_W],
             e[F_EXPA+u*25+:BZ_LU_W]
             ));
      if (sc_rho[i*BZ_RHO_W+:BZ_RHO_W] !== e[F_DATA+u*BZ_RHO_W+:BZ_RHO_W])
        fail($sformatf(
             "handle %0d user %0d: rho %0d, expected %0d",
             h,
             u,
             sc_rho[i*BZ_RHO_W+:BZ_RHO_W],
             e[F_DATA+u*BZ_RHO_W+:BZ_RHO_W]
             ));
    end
    lu_pend[h] = 1'b0;
    n_lu++;
  endtask

  // Pass 1 loads noise_var and rho 0
  task automatic check_alloc();
    for (int u = 0; u < BZ_NUSR; u++) begin
      int i;
      i = int'(alloc_check_hdl) * BZ_NUSR + u;
      if (sc_lu[i*BZ_LU_W+:BZ_LU_W] !== {8'd0, alloc_check_noise} || sc_rho[i*BZ_RHO_W+:BZ_RHO_W] !== '0)
        fail($sformatf(
             "handle %0d user %0d: Lu %0d rho %0d after allocation, expected %0d and 0",
             alloc_check_hdl,
             u,
             sc_lu[i*BZ_LU_W+:BZ_LU_W],
             sc_rho[i*BZ_RHO_W+:BZ_RHO_W],
             alloc_check_noise
             ));
    end
    n_alloc++;
  endtask

  initial begin
    int fd;
    longint at;
    if (!$value$plusargs("VEC=%s", dir)) dir = "build/scal-test";
    fd = $fopen({dir, "/scal_count.txt"}, "r");
    if (fd == 0) $fatal(1, "scal: no vectors in %s", dir);
    void'($fscanf(fd, "%d", nev));
    $fclose(fd);
    if (nev > MAX_EV) $fatal(1, "scal: too many events");
    $readmemh({dir, "/scal_ev.hex"}, ev);
    at = 8;
    for (int i = 0; i < nev; i++) begin
      at += longint'(ev[i][F_GAP+:8]);
      ev_cycle[i] = at;
    end
    for (int h = 0; h < BZ_NCTX; h++) begin
      gm_pend[h] = 1'b0;
      lu_pend[h] = 1'b0;
    end
    sc_ctx_ncode = $urandom;
    sc_ctx_mod   = {2{$urandom}};
    sc_ctx_noise = {2{$urandom}};

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (next_ev == nev);
    repeat (40) @(posedge clk);

    for (int h = 0; h < BZ_NCTX; h++) begin
      if (gm_pend[h]) fail($sformatf("IG and B of handle %0d never done", h));
      if (lu_pend[h]) fail($sformatf("Lu of handle %0d never done", h));
    end
    if (n_sum == 0 || n_lu == 0 || n_alloc == 0) fail("an event kind was never checked");
    if (errors != 0) $fatal(1, "scal: %0d errors", errors);
    $display("scal: PASS, %0d allocations, %0d rho, %0d sums", n_alloc, n_lu, n_sum);
    $finish;
  end

endmodule
