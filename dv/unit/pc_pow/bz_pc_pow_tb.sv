// Power unit testbench: the inverse's tokens and A buffer, the loader's H
// plane port and the committed limit table around one bz_pc_pow, checked
// against the precoder model
module bz_pc_pow_tb;

  `include "bz_pc_defs.vh"

  localparam int TIMEOUT = 3000000;
  localparam int MAX_SLOTS = 64;
  localparam int MAX_ROWS = 8192;
  localparam int MAX_SUBS = 1024;
  localparam int LOADED = 0;
  localparam int ERASED = 1;
  localparam int SKIPPED = 2;
  localparam int RATE_MARGIN = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic inv_tok_valid;
  logic pow_tok_ready;
  logic [PC_TOK_W-1:0] inv_tok;
  logic pow_h_req;
  logic pow_h_pair;
  logic [PC_HADDR_W-1:0] pow_h_addr;
  logic ld_h_gnt;
  logic [PC_HROW_W-1:0] ld_h_pow_rdata;
  logic pow_a_req;
  logic pow_a_pair;
  logic [PC_AADDR_W-1:0] pow_a_addr;
  logic inv_a_gnt;
  logic [PC_AWORD_W-1:0] inv_a_pow_rdata;
  logic pow_beta_busy;
  logic [PC_ANT_IDX_W-1:0] pow_limit_idx;
  logic [PC_LIMIT_W-1:0] ctl_limit;
  logic pow_stat_valid;
  logic [PC_ST_W-1:0] pow_stat;
  logic [PC_NPAIR-1:0] pow_beta_ready;
  logic [PC_BM_W-1:0] pow_bm0;
  logic [PC_BE_W-1:0] pow_be0;
  logic [PC_BM_W-1:0] pow_bm1;
  logic [PC_BE_W-1:0] pow_be1;
  logic [PC_NPAIR-1:0] pow_prep_done;
  logic [PC_NPAIR-1:0] ld_alloc;

  bz_pc_pow u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .inv_tok_valid  (inv_tok_valid),
      .pow_tok_ready  (pow_tok_ready),
      .inv_tok        (inv_tok),
      .pow_h_req      (pow_h_req),
      .pow_h_pair     (pow_h_pair),
      .pow_h_addr     (pow_h_addr),
      .ld_h_gnt       (ld_h_gnt),
      .ld_h_pow_rdata (ld_h_pow_rdata),
      .pow_a_req      (pow_a_req),
      .pow_a_pair     (pow_a_pair),
      .pow_a_addr     (pow_a_addr),
      .inv_a_gnt      (inv_a_gnt),
      .inv_a_pow_rdata(inv_a_pow_rdata),
      .pow_beta_busy  (pow_beta_busy),
      .pow_limit_idx  (pow_limit_idx),
      .ctl_limit      (ctl_limit),
      .pow_stat_valid (pow_stat_valid),
      .pow_stat       (pow_stat),
      .pow_beta_ready (pow_beta_ready),
      .pow_bm0        (pow_bm0),
      .pow_be0        (pow_be0),
      .pow_bm1        (pow_bm1),
      .pow_be1        (pow_be1),
      .pow_prep_done  (pow_prep_done),
      .ld_alloc       (ld_alloc)
  );

  // Vectors
  logic [31:0] slot_word[MAX_SLOTS];
  logic [PC_HROW_W-1:0] rows[MAX_ROWS];
  logic [1159:0] awords[MAX_SUBS];
  logic [15:0] limits[MAX_SLOTS*PC_NANT];
  logic [39:0] expect_word[MAX_SLOTS];
  logic [PC_ACC_W-1:0] acc_exp[MAX_SLOTS*PC_NANT];
  int nslots;
  int row_base[MAX_SLOTS];
  int sub_base[MAX_SLOTS];
  string vecdir;
  int gap_mode;

  function automatic int kind_of(int s);
    return int'(slot_word[s][1:0]);
  endfunction
  function automatic int ncode_of(int s);
    return int'(slot_word[s][3:2]);
  endfunction
  function automatic int pair_of(int s);
    return int'(slot_word[s][4]);
  endfunction
  function automatic int tag_of(int s);
    return int'(slot_word[s][8:5]);
  endfunction
  function automatic int nsub_of(int s);
    return int'(slot_word[s][19:9]);
  endfunction
  function automatic logic signed [7:0] r_of(int s);
    return slot_word[s][27:20];
  endfunction

  task automatic load();
    int fd;
    int nrows;
    int nsubs;
    if (!$value$plusargs("vecdir=%s", vecdir)) $fatal(1, "no +vecdir");
    if (!$value$plusargs("gaps=%d", gap_mode)) gap_mode = 0;
    fd = $fopen({vecdir, "/count.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open count.txt");
    if ($fscanf(fd, "%d %d %d", nslots, nrows, nsubs) != 3) $fatal(1, "bad count.txt");
    $fclose(fd);
    if (nslots > MAX_SLOTS || nrows > MAX_ROWS || nsubs > MAX_SUBS) $fatal(1, "vectors too large");
    $readmemh({vecdir, "/slots.hex"}, slot_word);
    $readmemh({vecdir, "/rows.hex"}, rows);
    $readmemh({vecdir, "/awords.hex"}, awords);
    $readmemh({vecdir, "/limits.hex"}, limits);
    $readmemh({vecdir, "/expect.hex"}, expect_word);
    $readmemh({vecdir, "/acc.hex"}, acc_exp);
    row_base[0] = 0;
    sub_base[0] = 0;
    for (int s = 1; s < nslots; s++) begin
      row_base[s] = row_base[s-1] + 8 * nsub_of(s - 1);
      sub_base[s] = sub_base[s-1] + nsub_of(s - 1);
    end
  endtask

  // Pair ownership as the loader sees it
  int pair_slot[2];
  logic [1:0] pair_busy;
  int errors = 0;

  // Limit table: the copy into the committed table happens at the end of
  // every cycle with pow_beta_busy low. While a step runs the pending table
  // is scrambled, so a late read or an early copy shows as a wrong beta.
  logic [15:0] pending[PC_NANT];
  logic [15:0] committed[PC_NANT];
  int next_loaded;

  function automatic int loaded_after(int s);
    for (int i = s; i < nslots; i++) begin
      if (kind_of(i) == LOADED) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    for (int a = 0; a < PC_NANT; a++) begin
      if (pow_beta_busy || next_loaded < 0) pending[a] <= 16'($urandom_range(1, 65535));
      else pending[a] <= limits[next_loaded*PC_NANT+a];
    end
  end

  always @(posedge clk) begin
    if (!pow_beta_busy) begin
      for (int a = 0; a < PC_NANT; a++) committed[a] <= pending[a];
    end
    ctl_limit <= committed[pow_limit_idx];
  end

  // H plane port: a loader write takes at most one cycle in eight
  logic [2:0] h_phase = 3'd0;
  int h_write_at = 8;
  logic [1:0] h_gnt_q;
  logic [PC_HROW_W-1:0] h_data_q[2];
  logic h_deny;

  always @(posedge clk) begin
    h_phase <= h_phase + 1'b1;
    if (h_phase == 3'd7) h_write_at <= ($urandom_range(0, 9) < 7) ? $urandom_range(0, 7) : 8;
  end

  assign h_deny   = (int'(h_phase) == h_write_at);
  assign ld_h_gnt = pow_h_req && !h_deny;

  always @(posedge clk) begin
    int s;
    h_gnt_q <= {h_gnt_q[0], ld_h_gnt};
    h_data_q[1] <= h_data_q[0];
    if (ld_h_gnt) begin
      s = pair_slot[pow_h_pair];
      if (!pair_busy[pow_h_pair]) begin
        $error("H read of pair %0d, which is not being prepared", pow_h_pair);
        errors++;
      end
      if (int'(pow_h_addr) >= 8 * nsub_of(s)) begin
        $error("H read of row %0d beyond slot %0d's %0d subcarriers", pow_h_addr, s, nsub_of(s));
        errors++;
        h_data_q[0] <= 'x;
      end else begin
        h_data_q[0] <= rows[row_base[s]+int'(pow_h_addr)];
      end
    end else begin
      h_data_q[0] <= {48{$urandom}};
    end
  end

  assign ld_h_pow_rdata = h_gnt_q[1] ? h_data_q[1] : {48{32'hDEAD_BEEF}};

  // A buffer port: an inverse write takes a cycle now and then
  logic [1:0] a_gnt_q;
  logic [PC_AWORD_W-1:0] a_data_q[2];
  logic a_deny = 1'b0;

  always @(posedge clk) a_deny <= ($urandom_range(0, 15) == 0);

  assign inv_a_gnt = pow_a_req && !a_deny;

  always @(posedge clk) begin
    int s;
    a_gnt_q <= {a_gnt_q[0], inv_a_gnt};
    a_data_q[1] <= a_data_q[0];
    if (inv_a_gnt) begin
      s = pair_slot[pow_a_pair];
      if (!pair_busy[pow_a_pair]) begin
        $error("A read of pair %0d, which is not being prepared", pow_a_pair);
        errors++;
      end
      if (int'(pow_a_addr) >= nsub_of(s)) begin
        $error("A read of subcarrier %0d beyond slot %0d", pow_a_addr, s);
        errors++;
        a_data_q[0] <= 'x;
      end else begin
        a_data_q[0] <= awords[sub_base[s]+int'(pow_a_addr)][PC_AWORD_W-1:0];
      end
    end else begin
      a_data_q[0] <= {37{$urandom}};
    end
  end

  assign inv_a_pow_rdata = a_gnt_q[1] ? a_data_q[1] : {37{32'hBAD0_F00D}};

  // Token source. Each slot's pair is allocated once the pair's previous
  // slot has ended in the power unit. The first token of a slot may wait
  // for the beta step of the slot before, so the rate is measured from the
  // second.
  int slot_start[MAX_SLOTS];
  int slot_last_take[MAX_SLOTS];
  int tokens_sent = 0;
  logic all_sent = 1'b0;

  task automatic send(logic [PC_TOK_W-1:0] tok);
    inv_tok_valid <= 1'b1;
    inv_tok <= tok;
    @(posedge clk);
    while (!pow_tok_ready) @(posedge clk);
    inv_tok_valid <= 1'b0;
    inv_tok <= {PC_TOK_W{1'bx}};
    tokens_sent++;
  endtask

  function automatic logic [PC_TOK_W-1:0] token(int s, int k, bit first, bit last, bit abort,
                                                 int pair);
    logic [PC_TOK_W-1:0] t;
    t = '0;
    t[PC_TOK_K_LSB+:PC_AADDR_W] = k[PC_AADDR_W-1:0];
    t[PC_TOK_TAG_LSB+:PC_TAG_W] = tag_of(s);
    t[PC_TOK_NCODE_LSB+:PC_NCODE_W] = ncode_of(s);
    t[PC_TOK_PAIR_BIT] = pair[0];
    t[PC_TOK_FIRST_BIT] = first;
    t[PC_TOK_LAST_BIT] = last;
    t[PC_TOK_ABORT_BIT] = abort;
    return t;
  endfunction

  task automatic gap();
    int n;
    case (gap_mode)
      0: n = 0;
      1: n = $urandom_range(0, 3) == 0 ? $urandom_range(1, 80) : 0;
      default: n = $urandom_range(0, 70);
    endcase
    repeat (n) @(posedge clk);
  endtask

  initial begin
    int p;
    int n;
    inv_tok_valid = 1'b0;
    inv_tok = '0;
    ld_alloc = '0;
    pair_busy = '0;
    load();
    next_loaded = loaded_after(0);
    wait (rst_n);
    repeat (4) @(posedge clk);
    for (int s = 0; s < nslots; s++) begin
      p = pair_of(s);
      n = nsub_of(s);
      if (kind_of(s) == SKIPPED) begin
        send(token(s, 0, 1, 1, 1, $urandom_range(0, 1)));
        continue;
      end
      while (pair_busy[p]) @(posedge clk);
      pair_slot[p] = s;
      pair_busy[p] = 1'b1;
      ld_alloc[p] <= 1'b1;
      @(posedge clk);
      ld_alloc <= '0;
      @(posedge clk);
      if (pow_beta_ready[p]) begin
        $error("pow_beta_ready[%0d] still set after ld_alloc", p);
        errors++;
      end
      for (int k = 0; k < n; k++) begin
        if (gap_mode != 0) gap();
        send(token(s, k, k == 0, (kind_of(s) == LOADED) && (k == n - 1), 0, p));
        if (k == 1) slot_start[s] = cycle;
        slot_last_take[s] = cycle;
      end
      if (kind_of(s) == ERASED) send(token(s, 0, 0, 0, 1, p));
      if (gap_mode == 0 && kind_of(s) == LOADED && slot_last_take[s] - slot_start[s] >
          64 * (n - 2) + RATE_MARGIN) begin
        $error("slot %0d: %0d subcarriers took %0d cycles at the token port", s, n,
               slot_last_take[s] - slot_start[s]);
        errors++;
      end
    end
    all_sent = 1'b1;
  end

  // Status, beta and the ends of preparation, in slot order
  int stat_idx = 0;
  int max_latency = 0;

  always @(posedge clk) begin
    int s;
    int p;
    logic [PC_ST_W-1:0] want;
    logic [39:0] e;
    if (rst_n && pow_stat_valid) begin
      s = stat_idx;
      p = pair_of(s);
      e = expect_word[s];
      if (s >= nslots) begin
        $error("status entry beyond the last slot");
        errors++;
      end else if (kind_of(s) == LOADED) begin
        want = {e[23:16], e[15:0], 1'b0, 4'(tag_of(s)), e[29:24]};
        if (pow_stat !== want) begin
          $error("slot %0d status %h, model %h (bm %0d be %0d c %0d, %0d step-downs)", s, pow_stat,
                 want, e[15:0], $signed(e[23:16]), e[29:24], e[39:32]);
          errors++;
        end
        if (!pow_beta_ready[p] || (p == 0 ? {pow_be0, pow_bm0} : {pow_be1, pow_bm1}) !==
            e[23:0]) begin
          $error("slot %0d: beta of pair %0d not ready or wrong", s, p);
          errors++;
        end
        if (pow_prep_done != (2'b01 << p)) begin
          $error("slot %0d: prep_done %b with the status entry", s, pow_prep_done);
          errors++;
        end
        if (cycle - slot_last_take[s] > max_latency) max_latency = cycle - slot_last_take[s];
        $display("slot %0d: bm %0d be %0d antenna %0d, %0d step-downs, %0d cycles after the last token",
                 s, e[15:0], $signed(e[23:16]), e[29:24], e[39:32], cycle - slot_last_take[s]);
      end else begin
        want = '0;
        want[PC_ST_ERASED_BIT] = 1'b1;
        want[PC_ST_TAG_LSB+:PC_TAG_W] = 4'(tag_of(s));
        if (pow_stat !== want) begin
          $error("slot %0d erased status %h", s, pow_stat);
          errors++;
        end
        if (kind_of(s) == ERASED && pow_prep_done != (2'b01 << p)) begin
          $error("slot %0d: erased slot without prep_done", s);
          errors++;
        end
        if (kind_of(s) == SKIPPED && pow_prep_done != 2'b00) begin
          $error("slot %0d: skipped slot gave prep_done %b", s, pow_prep_done);
          errors++;
        end
      end
      if (s < nslots && kind_of(s) != SKIPPED) pair_busy[p] = 1'b0;
      stat_idx++;
      next_loaded = loaded_after(stat_idx);
    end else if (rst_n && pow_prep_done != 2'b00) begin
      $error("prep_done %b without a status entry", pow_prep_done);
      errors++;
    end
  end

  // Accumulators and running exponent as the beta step starts: the last
  // antenna's write lands in the cycle after pow_acc_last_done
  int beta_slot = 0;
  logic acc_check = 1'b0;

  always @(posedge clk) begin
    int s;
    acc_check <= rst_n && u_dut.pow_acc_last_done;
    if (acc_check) begin
      s = beta_slot;
      while (s < nslots && kind_of(s) != LOADED) s++;
      beta_slot = s + 1;
      for (int a = 0; a < PC_NANT; a++) begin
        if (u_dut.u_acc.acc_q[a] !== acc_exp[s*PC_NANT+a]) begin
          $error("slot %0d acc[%0d] %h, model %h", s, a, u_dut.u_acc.acc_q[a],
                 acc_exp[s*PC_NANT+a]);
          errors++;
        end
      end
      if (u_dut.pow_r_q[7:0] !== r_of(s)) begin
        $error("slot %0d R %0d, model %0d", s, $signed(u_dut.pow_r_q[7:0]), r_of(s));
        errors++;
      end
    end
  end

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (all_sent && stat_idx == nslots);
      begin
        repeat (TIMEOUT) @(posedge clk);
        $error("watchdog: %0d of %0d status entries, %0d tokens", stat_idx, nslots, tokens_sent);
      end
    join_any
    repeat (200) @(posedge clk);
    if (stat_idx != nslots || errors != 0) begin
      $error("FAIL: %0d of %0d slots, %0d errors", stat_idx, nslots, errors);
    end else begin
      $display("PASS: %0d slots bit-exact, beta at most %0d cycles after a slot's last token",
               nslots, max_latency);
    end
    $finish;
  end

endmodule
