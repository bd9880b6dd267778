// Inverse unit testbench: model vectors at full rate or with gaps and stalls,
// every A word read back through the power port and compared bit-exact,
// symbol-port reads of settled words, tokens in order and the clamp count of
// completed slots
`timescale 1ns / 1ps
module bz_pc_inv_tb;
  `include "bz_pc_defs.vh"

  localparam integer MAX_VEC = 4096;
  localparam integer SLOT_LEN = 64;
  localparam integer NSLOT_K = 256;
  localparam integer TIMEOUT = 2000000;
  // Inverse latency the power pass budget allows, C word taken to token out
  localparam integer MAX_LAT = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic ld_c_valid = 1'b0;
  wire inv_c_ready;
  logic [PC_CWORD_W-1:0] ld_c_word = '0;
  logic [PC_MASK_W-1:0] ld_c_mask = '0;
  logic [PC_TOK_W-1:0] ld_c_tok = '0;
  wire inv_tok_valid;
  logic pow_tok_ready = 1'b0;
  wire [PC_TOK_W-1:0] inv_tok;
  logic pow_a_req = 1'b0;
  logic pow_a_pair = 1'b0;
  logic [PC_AADDR_W-1:0] pow_a_addr = '0;
  wire inv_a_gnt;
  wire [PC_AWORD_W-1:0] inv_a_pow_rdata;
  logic sym_a_req = 1'b0;
  logic sym_a_pair = 1'b0;
  logic [PC_AADDR_W-1:0] sym_a_addr = '0;
  wire [PC_AWORD_W-1:0] inv_a_sym_rdata;
  wire [3:0] inv_clamp_count;

  // Vectors
  logic [PC_CWORD_W-1:0] vec_c[MAX_VEC];
  logic [PC_MASK_W-1:0] vec_mask[MAX_VEC];
  logic [PC_AWORD_W-1:0] vec_a[MAX_VEC];
  integer vec_clamps[MAX_VEC];
  integer vec_take[MAX_VEC];
  logic vec_pair[MAX_VEC];
  logic [PC_AADDR_W-1:0] vec_k[MAX_VEC];
  integer nvec;
  integer gaps;
  string vec_dir;

  // Scoreboard
  logic [PC_TOK_W-1:0] tok_sent[$];
  integer tok_vec[$];
  integer rd_vec[$];
  integer pending[2];
  logic [PC_AWORD_W-1:0] shadow[2][NSLOT_K];
  logic shadow_valid[2][NSLOT_K];
  integer shadow_vec[2][NSLOT_K];
  logic k_busy[2][NSLOT_K];
  integer cycle = 0;
  integer errors = 0;
  integer words_checked = 0;
  integer sym_checked = 0;
  integer tokens_seen = 0;
  integer clamp_expected = 0;
  integer clamp_seen = 0;
  integer clamp_dropped = 0;
  integer stalls = 0;
  integer lat_min = 1000000;
  integer lat_max = 0;
  integer out_fd;
  logic driver_done = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  bz_pc_inv dut (
      .clk(clk),
      .rst_n(rst_n),
      .ld_c_valid(ld_c_valid),
      .inv_c_ready(inv_c_ready),
      .ld_c_word(ld_c_word),
      .ld_c_mask(ld_c_mask),
      .ld_c_tok(ld_c_tok),
      .inv_tok_valid(inv_tok_valid),
      .pow_tok_ready(pow_tok_ready),
      .inv_tok(inv_tok),
      .pow_a_req(pow_a_req),
      .pow_a_pair(pow_a_pair),
      .pow_a_addr(pow_a_addr),
      .inv_a_gnt(inv_a_gnt),
      .inv_a_pow_rdata(inv_a_pow_rdata),
      .sym_a_req(sym_a_req),
      .sym_a_pair(sym_a_pair),
      .sym_a_addr(sym_a_addr),
      .inv_a_sym_rdata(inv_a_sym_rdata),
      .inv_clamp_count(inv_clamp_count)
  );

  function automatic integer off_index(input integer u, input integer v);
    return 7 * u - u * (u - 1) / 2 + v - u - 1;
  endfunction

  // inv_in.txt: mask s cd[8] (co_re co_im)[28]
  // inv_out.txt: Am diag[8] (off_re off_im)[28] ea clamp_bits
  task automatic read_vectors();
    integer fin;
    integer fout;
    integer r;
    integer val;
    integer bits;
    integer w;
    fin  = $fopen({vec_dir, "/inv_in.txt"}, "r");
    fout = $fopen({vec_dir, "/inv_out.txt"}, "r");
    if (fin == 0 || fout == 0) begin
      $fatal(1, "cannot open vectors in %s", vec_dir);
    end
    nvec = 0;
    while (nvec < MAX_VEC) begin
      r = $fscanf(fin, "%d", val);
      if (r != 1) break;
      vec_mask[nvec] = val[PC_MASK_W-1:0];
      vec_c[nvec] = '0;
      r = $fscanf(fin, "%d", val);
      vec_c[nvec][PC_C_EXP_LSB+:PC_C_EXP_W] = val[PC_C_EXP_W-1:0];
      for (w = 0; w < PC_NUSR; w++) begin
        r = $fscanf(fin, "%d", val);
        vec_c[nvec][PC_CD_W*w+:PC_CD_W] = val[PC_CD_W-1:0];
      end
      for (w = 0; w < 2 * PC_NOFF; w++) begin
        r = $fscanf(fin, "%d", val);
        vec_c[nvec][PC_C_CO_LSB+PC_CO_W*w+:PC_CO_W] = val[PC_CO_W-1:0];
      end
      vec_a[nvec] = '0;
      for (w = 0; w < PC_NUSR; w++) begin
        r = $fscanf(fout, "%d", val);
        vec_a[nvec][PC_AM_W*w+:PC_AM_W] = val[PC_AM_W-1:0];
      end
      for (w = 0; w < 2 * PC_NOFF; w++) begin
        r = $fscanf(fout, "%d", val);
        vec_a[nvec][PC_A_OFF_LSB+PC_AM_W*w+:PC_AM_W] = val[PC_AM_W-1:0];
      end
      r = $fscanf(fout, "%d", val);
      vec_a[nvec][PC_A_EA_LSB+:PC_EA_W] = val[PC_EA_W-1:0];
      r = $fscanf(fout, "%d", bits);
      if (r != 1) begin
        $fatal(1, "inv_out.txt is short at vector %0d", nvec);
      end
      vec_clamps[nvec] = $countones(bits[7:0]);
      nvec++;
    end
    $fclose(fin);
    $fclose(fout);
  endtask

  function automatic logic [PC_TOK_W-1:0] make_tok(input logic abort, input logic last, input logic first,
                                                   input integer slot, input integer k);
    logic [PC_TOK_W-1:0] t;
    t = '0;
    t[PC_TOK_ABORT_BIT] = abort;
    t[PC_TOK_LAST_BIT] = last;
    t[PC_TOK_FIRST_BIT] = first;
    t[PC_TOK_PAIR_BIT] = slot[0];
    t[PC_TOK_TAG_LSB+:PC_TAG_W] = slot[PC_TAG_W-1:0];
    t[PC_TOK_K_LSB+:PC_AADDR_W] = k[PC_AADDR_W-1:0];
    return t;
  endfunction

  // One transfer on the C port; counts the cycles it waited for ready
  task automatic send(input logic [PC_TOK_W-1:0] tok, input integer vec);
    integer waited;
    ld_c_valid <= 1'b1;
    ld_c_tok   <= tok;
    if (vec >= 0) begin
      ld_c_word <= vec_c[vec];
      ld_c_mask <= vec_mask[vec];
    end else begin
      ld_c_word <= {PC_CWORD_W{1'bx}};
      ld_c_mask <= {PC_MASK_W{1'bx}};
    end
    tok_sent.push_back(tok);
    tok_vec.push_back(vec);
    if (vec >= 0) begin
      pending[tok[PC_TOK_PAIR_BIT]]++;
      vec_pair[vec] = tok[PC_TOK_PAIR_BIT];
      vec_k[vec] = tok[PC_TOK_K_LSB+:PC_AADDR_W];
      k_busy[tok[PC_TOK_PAIR_BIT]][tok[PC_TOK_K_LSB+:PC_AADDR_W]] = 1'b1;
    end
    waited = 0;
    @(posedge clk);
    while (!inv_c_ready) begin
      waited++;
      @(posedge clk);
    end
    if (vec >= 0) begin
      vec_take[vec] = cycle - 1;
      if (waited != 0) begin
        stalls++;
      end
    end
    ld_c_valid <= 1'b0;
    ld_c_word  <= {PC_CWORD_W{1'bx}};
  endtask

  // Slots of 64 subcarriers on alternating pairs. With gaps, one C word in ten
  // follows the one before at once, as after a stall upstream. Every fifth slot is erased
  // by an abort token after 21 of its words, and every seventh is skipped
  // with a lone abort token.
  initial begin : driver
    integer n;
    integer slot;
    integer k;
    integer slot_clamps;
    integer next_time;
    logic   last;
    if (!$value$plusargs("VEC=%s", vec_dir)) begin
      $fatal(1, "+VEC=<dir> is required");
    end
    if (!$value$plusargs("GAPS=%d", gaps)) begin
      gaps = 0;
    end
    read_vectors();
    if (nvec < 1) begin
      $fatal(1, "no vectors");
    end
    out_fd = $fopen({vec_dir, gaps ? "/rtl_out_gaps.txt" : "/rtl_out.txt"}, "w");
    pending[0] = 0;
    pending[1] = 0;
    for (int q = 0; q < 2; q++) begin
      for (int k = 0; k < NSLOT_K; k++) begin
        shadow_valid[q][k] = 1'b0;
        k_busy[q][k] = 1'b0;
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    slot = 0;
    k = 0;
    slot_clamps = 0;
    next_time = cycle;
    for (n = 0; n < nvec; n++) begin
      if (k == 0 && slot % 7 == 5) begin
        send(make_tok(1'b1, 1'b0, 1'b1, slot, 0), -1);
        slot++;
      end
      while (cycle < next_time) @(posedge clk);
      last = (k == SLOT_LEN - 1) || (n == nvec - 1);
      send(make_tok(1'b0, last, k == 0, slot, k), n);
      next_time = vec_take[n] + (
          !gaps ? SLOT_LEN : ($urandom_range(0, 9) == 0) ? 0 : SLOT_LEN + $urandom_range(0, 3) * $urandom_range(0, 60));
      slot_clamps += vec_clamps[n];
      if (last) begin
        clamp_expected += slot_clamps;
        slot_clamps = 0;
        slot++;
        k = 0;
      end else if (slot % 5 == 3 && k == 20) begin
        repeat (gaps ? $urandom_range(0, 40) : 1) @(posedge clk);
        send(make_tok(1'b1, 1'b0, 1'b0, slot, 0), -1);
        clamp_dropped += slot_clamps;
        slot_clamps = 0;
        slot++;
        k = 0;
      end else begin
        k++;
      end
    end
    driver_done <= 1'b1;
  end

  // Power unit side: tokens in order, then each word read through the port
  // With gaps the power unit also stops for 900 cycles in every 6,000, long
  // enough to fill every engine and hold the C port
  always @(posedge clk) begin
    if (gaps) begin
      pow_tok_ready <= ($urandom_range(0, 3) != 0) && (cycle % 6000 < 5100);
    end else begin
      pow_tok_ready <= rst_n;
    end
  end

  always @(posedge clk) begin
    logic [PC_TOK_W-1:0] want;
    integer vec;
    integer lat;
    if (rst_n && inv_tok_valid && pow_tok_ready) begin
      tokens_seen++;
      if (tok_sent.size() == 0) begin
        $error("token %h with none outstanding", inv_tok);
        errors++;
      end else begin
        want = tok_sent.pop_front();
        vec  = tok_vec.pop_front();
        if (inv_tok !== want) begin
          $error("token %h, expected %h", inv_tok, want);
          errors++;
        end
        if (vec >= 0) begin
          lat = cycle - vec_take[vec];
          lat_min = (lat < lat_min) ? lat : lat_min;
          lat_max = (lat > lat_max) ? lat : lat_max;
          rd_vec.push_back(vec);
          pending[want[PC_TOK_PAIR_BIT]]--;
          shadow[want[PC_TOK_PAIR_BIT]][want[PC_TOK_K_LSB+:PC_AADDR_W]] = vec_a[vec];
          shadow_valid[want[PC_TOK_PAIR_BIT]][want[PC_TOK_K_LSB+:PC_AADDR_W]] = 1'b1;
          shadow_vec[want[PC_TOK_PAIR_BIT]][want[PC_TOK_K_LSB+:PC_AADDR_W]] = vec;
          k_busy[want[PC_TOK_PAIR_BIT]][want[PC_TOK_K_LSB+:PC_AADDR_W]] = 1'b0;
        end
      end
    end
  end

  // Power-port reads: request held until granted, data two cycles later.
  // With gaps the port also re-reads settled words while idle, which meets
  // the inverse's writes to the same buffer. Re-reads are numbered from
  // MAX_VEC up.
  integer pow_cur = -1;
  integer pow_g1 = -1;
  integer pow_g2 = -1;
  integer rereads = 0;
  always @(posedge clk) begin
    integer q;
    integer k;
    pow_g2 <= pow_g1;
    pow_g1 <= (pow_a_req && inv_a_gnt) ? pow_cur : -1;
    if (pow_a_req && inv_a_gnt) begin
      pow_a_req <= 1'b0;
    end
    if ((!pow_a_req || inv_a_gnt) && rd_vec.size() != 0 && (!gaps || $urandom_range(0, 2) != 0)) begin
      pow_cur = rd_vec.pop_front();
      pow_a_req  <= 1'b1;
      pow_a_pair <= tok_pair(pow_cur);
      pow_a_addr <= tok_k(pow_cur);
    end else if ((!pow_a_req || inv_a_gnt) && gaps && !driver_done && $urandom_range(0, 1) == 0) begin
      q = $urandom_range(0, 1);
      k = $urandom_range(0, SLOT_LEN - 1);
      if (shadow_valid[q][k] && !k_busy[q][k]) begin
        pow_cur = MAX_VEC + shadow_vec[q][k];
        pow_a_req  <= 1'b1;
        pow_a_pair <= q[0];
        pow_a_addr <= k[PC_AADDR_W-1:0];
      end
    end
    if (pow_g2 >= MAX_VEC) begin
      rereads++;
      if (inv_a_pow_rdata !== vec_a[pow_g2-MAX_VEC]) begin
        errors++;
        $error("re-read of vector %0d: A word differs", pow_g2 - MAX_VEC);
        report_word(inv_a_pow_rdata, vec_a[pow_g2-MAX_VEC]);
      end
    end else if (pow_g2 >= 0) begin
      words_checked++;
      write_word(pow_g2, inv_a_pow_rdata);
      if (inv_a_pow_rdata !== vec_a[pow_g2]) begin
        errors++;
        $error("vector %0d: A word differs", pow_g2);
        report_word(inv_a_pow_rdata, vec_a[pow_g2]);
      end
    end
  end

  function automatic logic tok_pair(input integer vec);
    return vec_pair[vec];
  endfunction

  function automatic logic [PC_AADDR_W-1:0] tok_k(input integer vec);
    return vec_k[vec];
  endfunction

  // Symbol-port reads of words whose pair has nothing in flight
  logic [PC_AWORD_W-1:0] sym_want0;
  logic [PC_AWORD_W-1:0] sym_want1;
  logic [PC_AWORD_W-1:0] sym_want2;
  logic sym_g1 = 1'b0;
  logic sym_g2 = 1'b0;
  always @(posedge clk) begin
    integer q;
    integer k;
    sym_g2 <= sym_g1;
    sym_want2 <= sym_want1;
    sym_want1 <= sym_want0;
    sym_g1 <= sym_a_req;
    sym_a_req <= 1'b0;
    if (gaps && rst_n && $urandom_range(0, 3) == 0) begin
      q = $urandom_range(0, 1);
      k = $urandom_range(0, SLOT_LEN - 1);
      if (pending[q] == 0 && shadow_valid[q][k]) begin
        sym_a_req  <= 1'b1;
        sym_a_pair <= q[0];
        sym_a_addr <= k[PC_AADDR_W-1:0];
        sym_want0  <= shadow[q][k];
      end
    end
    if (sym_g2) begin
      sym_checked++;
      if (inv_a_sym_rdata !== sym_want2) begin
        errors++;
        $error("symbol-port read differs");
        report_word(inv_a_sym_rdata, sym_want2);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      clamp_seen <= clamp_seen + inv_clamp_count;
    end
  end

  task automatic report_word(input logic [PC_AWORD_W-1:0] got, input logic [PC_AWORD_W-1:0] want);
    integer w;
    for (w = 0; w < PC_NUSR; w++) begin
      if (got[PC_AM_W*w+:PC_AM_W] !== want[PC_AM_W*w+:PC_AM_W]) begin
        $display("  diag %0d: %0d, expected %0d", w, $signed(got[PC_AM_W*w+:PC_AM_W]), $signed(
                                                                                           want[PC_AM_W*w+:PC_AM_W]));
      end
    end
    for (w = 0; w < 2 * PC_NOFF; w++) begin
      if (got[PC_A_OFF_LSB+PC_AM_W*w+:PC_AM_W] !== want[PC_A_OFF_LSB+PC_AM_W*w+:PC_AM_W]) begin
        $display("  off %0d %s: %0d, expected %0d", w / 2, (w % 2) ? "Q" : "I",
                 $signed(got[PC_A_OFF_LSB+PC_AM_W*w+:PC_AM_W]), $signed(want[PC_A_OFF_LSB+PC_AM_W*w+:PC_AM_W]));
      end
    end
    if (got[PC_A_EA_LSB+:PC_EA_W] !== want[PC_A_EA_LSB+:PC_EA_W]) begin
      $display("  ea: %0d, expected %0d", $signed(got[PC_A_EA_LSB+:PC_EA_W]), $signed(want[PC_A_EA_LSB+:PC_EA_W]));
    end
  endtask

  // RTL results for the error-bound check, in the layout of inv_out.txt
  task automatic write_word(input integer vec, input logic [PC_AWORD_W-1:0] got);
    integer w;
    $fwrite(out_fd, "%0d", vec);
    for (w = 0; w < PC_NUSR; w++) begin
      $fwrite(out_fd, " %0d", $signed(got[PC_AM_W*w+:PC_AM_W]));
    end
    for (w = 0; w < 2 * PC_NOFF; w++) begin
      $fwrite(out_fd, " %0d", $signed(got[PC_A_OFF_LSB+PC_AM_W*w+:PC_AM_W]));
    end
    $fwrite(out_fd, " %0d\n", $signed(got[PC_A_EA_LSB+:PC_EA_W]));
  endtask

  // End of test
  initial begin : finish
    wait (driver_done);
    wait (tok_sent.size() == 0 && rd_vec.size() == 0 && pow_g1 < 0 && pow_g2 < 0 && !pow_a_req);
    repeat (400) @(posedge clk);
    $fclose(out_fd);
    if (words_checked !== nvec) begin
      errors++;
      $error("%0d A words checked of %0d", words_checked, nvec);
    end
    if (clamp_seen !== clamp_expected) begin
      errors++;
      $error("clamp count %0d, expected %0d", clamp_seen, clamp_expected);
    end
    if (!gaps && stalls != 0) begin
      errors++;
      $error("%0d C words waited for ready at full rate", stalls);
    end
    if (!gaps && lat_max > MAX_LAT) begin
      errors++;
      $error("latency %0d above %0d", lat_max, MAX_LAT);
    end
    $display("pc_inv: %0d vectors, %0d A words and %0d symbol-port reads checked, %0d tokens", nvec, words_checked,
             sym_checked, tokens_seen);
    $display("pc_inv: latency from C word to token %0d to %0d cycles, %0d stalls", lat_min, lat_max, stalls);
    $display("pc_inv: %0d power-port re-reads checked", rereads);
    $display("pc_inv: %0d clamps counted, %0d dropped with erased slots", clamp_seen, clamp_dropped);
    if (errors != 0) begin
      $fatal(1, "pc_inv: %0d errors", errors);
    end
    $display("pc_inv: PASS");
    $finish;
  end

  initial begin : watchdog
    #(2 * TIMEOUT);
    $fatal(1, "pc_inv: timeout");
  end

endmodule
