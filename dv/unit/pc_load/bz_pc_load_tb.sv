// Loader unit testbench: the channel source, a descriptor queue, and models of
// the inverse, the power pass and the symbols and antennas units around it
module bz_pc_load_tb;

  `include "bz_pc_defs.vh"

  localparam int TIMEOUT = 3000000;
  localparam int CWORD_HEX = (PC_CWORD_W + 3) / 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Options
  int unsigned seed;
  int gap_pct;
  int inv_stall_pct;
  int sym_stall_pct;
  int release_delay;
  bit rate_mode;
  string vecdir;

  // DUT ports
  logic s_chn_tvalid;
  logic s_chn_tready;
  logic [PC_AXIS_W-1:0] s_chn_tdata;
  logic [PC_CHN_TUSER_W-1:0] s_chn_tuser;
  logic s_chn_tlast;
  logic ctl_desc_valid;
  logic [PC_DESC_W-1:0] ctl_desc;
  logic ld_desc_take;
  logic ld_c_valid;
  logic inv_c_ready;
  logic [PC_CWORD_W-1:0] ld_c_word;
  logic [PC_MASK_W-1:0] ld_c_mask;
  logic [PC_TOK_W-1:0] ld_c_tok;
  logic pow_h_req;
  logic pow_h_pair;
  logic [PC_HADDR_W-1:0] pow_h_addr;
  logic ld_h_gnt;
  logic [PC_HROW_W-1:0] ld_h_pow_rdata;
  logic ant_h_req;
  logic ant_h_pair;
  logic [PC_HADDR_W-1:0] ant_h_addr;
  logic [PC_HROW_W-1:0] ld_h_ant_rdata;
  logic [PC_NPAIR-1:0] pow_prep_done;
  logic [PC_NPAIR-1:0] ant_use_done;
  logic [PC_NPAIR-1:0] ld_alloc;
  logic ld_slot_valid;
  logic sym_slot_ready;
  logic [PC_SLOT_W-1:0] ld_slot;
  logic ld_chn_err;

  bz_pc_load u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_chn_tvalid  (s_chn_tvalid),
      .s_chn_tready  (s_chn_tready),
      .s_chn_tdata   (s_chn_tdata),
      .s_chn_tuser   (s_chn_tuser),
      .s_chn_tlast   (s_chn_tlast),
      .ctl_desc_valid(ctl_desc_valid),
      .ctl_desc      (ctl_desc),
      .ld_desc_take  (ld_desc_take),
      .ld_c_valid    (ld_c_valid),
      .inv_c_ready   (inv_c_ready),
      .ld_c_word     (ld_c_word),
      .ld_c_mask     (ld_c_mask),
      .ld_c_tok      (ld_c_tok),
      .pow_h_req     (pow_h_req),
      .pow_h_pair    (pow_h_pair),
      .pow_h_addr    (pow_h_addr),
      .ld_h_gnt      (ld_h_gnt),
      .ld_h_pow_rdata(ld_h_pow_rdata),
      .ant_h_req     (ant_h_req),
      .ant_h_pair    (ant_h_pair),
      .ant_h_addr    (ant_h_addr),
      .ld_h_ant_rdata(ld_h_ant_rdata),
      .pow_prep_done (pow_prep_done),
      .ant_use_done  (ant_use_done),
      .ld_alloc      (ld_alloc),
      .ld_slot_valid (ld_slot_valid),
      .sym_slot_ready(sym_slot_ready),
      .ld_slot       (ld_slot),
      .ld_chn_err    (ld_chn_err)
  );

  // Vectors
  int n_desc;
  int n_pkt;
  int n_tok;
  int n_word;
  int n_rec;
  int n_err;
  int desc_ncode[$];
  int desc_blocks[$];
  int desc_mask[$];
  int desc_alpha[$];
  logic [PC_AXIS_W-1:0] beat_data[$];
  logic [3:0] beat_tag[$];
  logic beat_last[$];
  int pkt_start[$];
  int pkt_len[$];
  int tok_exp[$][7];
  logic [PC_CWORD_W-1:0] word_exp[$];
  int rec_exp[$][7];

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $error("%s", msg);
  endtask

  task automatic load_vectors();
    int fd;
    int code;
    int a, b, c, d, e, f, g;
    logic [PC_AXIS_W-1:0] data;
    logic [PC_CWORD_W-1:0] word;
    fd = $fopen({vecdir, "/count.txt"}, "r");
    if (fd == 0) $fatal(1, "no vectors in %s", vecdir);
    code = $fscanf(fd, "%d %d %d %d %d %d", n_desc, n_pkt, n_tok, n_word, n_rec, n_err);
    $fclose(fd);
    fd = $fopen({vecdir, "/desc.txt"}, "r");
    for (int i = 0; i < n_desc; i++) begin
      code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
      desc_ncode.push_back(a);
      desc_blocks.push_back(b);
      desc_mask.push_back(c);
      desc_alpha.push_back(d);
    end
    $fclose(fd);
    fd = $fopen({vecdir, "/chn.txt"}, "r");
    while ($fscanf(fd, "%h %d %h", a, b, data) == 3) begin
      beat_tag.push_back(a[3:0]);
      beat_last.push_back(b[0]);
      beat_data.push_back(data);
    end
    $fclose(fd);
    fd = $fopen({vecdir, "/pkt.txt"}, "r");
    for (int i = 0; i < n_pkt; i++) begin
      code = $fscanf(fd, "%d %d", a, b);
      pkt_start.push_back(a);
      pkt_len.push_back(b);
    end
    $fclose(fd);
    fd = $fopen({vecdir, "/tok.txt"}, "r");
    for (int i = 0; i < n_tok; i++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g);
      tok_exp.push_back('{a, b, c, d, e, f, g});
    end
    $fclose(fd);
    fd = $fopen({vecdir, "/cword.txt"}, "r");
    for (int i = 0; i < n_word; i++) begin
      code = $fscanf(fd, "%h", word);
      word_exp.push_back(word);
    end
    $fclose(fd);
    fd = $fopen({vecdir, "/rec.txt"}, "r");
    for (int i = 0; i < n_rec; i++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g);
      rec_exp.push_back('{a, b, c, d, e, f, g});
    end
    $fclose(fd);
    $display("[tb] %0d descriptors, %0d packets (%0d beats), %0d tokens, %0d Gram words, %0d slots",
             n_desc, n_pkt, beat_data.size(), n_tok, n_word, n_rec);
  endtask

  // Row (k, g) of a slot as the H plane holds it, from the beats sent
  function automatic logic [PC_HROW_W-1:0] exp_row(input int pkt, input int addr);
    logic [PC_HROW_W-1:0] row;
    logic [PC_AXIS_W-1:0] beat;
    for (int u = 0; u < PC_NUSR; u++) begin
      beat = beat_data[pkt_start[pkt]+8*addr+u];
      for (int j = 0; j < PC_NGRP; j++) begin
        row[j*PC_HWORD_W+u*PC_HCPLX_W+:PC_CHN_W] = beat[j*PC_LANE_W+:PC_CHN_W];
        row[j*PC_HWORD_W+u*PC_HCPLX_W+PC_CHN_W+:PC_CHN_W] = beat[j*PC_LANE_W+16+:PC_CHN_W];
      end
    end
    return row;
  endfunction

  // Descriptor queue
  int pushed = 0;
  int taken = 0;
  int push_wait = 0;

  always_comb begin
    int head;
    head = (taken < n_desc) ? taken : 0;
    ctl_desc_valid = (pushed > taken);
    ctl_desc = '0;
    ctl_desc[PC_DESC_TAG_LSB+:PC_TAG_W] = 4'(taken % 16);
    if (n_desc > 0) begin
      ctl_desc[PC_DESC_NCODE_LSB+:PC_NCODE_W] = 2'(desc_ncode[head]);
      ctl_desc[PC_DESC_BLOCKS_LSB+:PC_BLK_W] = 4'(desc_blocks[head]);
      ctl_desc[PC_DESC_MASK_LSB+:PC_MASK_W] = 8'(desc_mask[head]);
      ctl_desc[PC_DESC_ALPHA_LSB+:PC_ALPHA_W] = 24'(desc_alpha[head]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ld_desc_take) taken <= taken + 1;
      if (push_wait > 0) begin
        push_wait <= push_wait - 1;
      end else if (pushed < n_desc && (pushed - taken) < PC_QDEPTH) begin
        pushed <= pushed + 1;
        push_wait <= $urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0;
      end
    end
  end

  // Channel source
  int beat_idx = 0;
  int stalls_mid = 0;
  int stalls_first = 0;
  bit in_packet = 0;
  bit first_wait_q = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_chn_tvalid <= 1'b0;
    end else begin
      if (s_chn_tvalid && s_chn_tready) begin
        in_packet <= !s_chn_tlast;
        beat_idx  <= beat_idx + 1;
      end
      if (s_chn_tvalid && !s_chn_tready && in_packet) stalls_mid <= stalls_mid + 1;
      // A first beat of the expected tag waits only for its descriptor or a
      // pair, after the cycle in which the loader looks at it
      first_wait_q <= s_chn_tvalid && !s_chn_tready && !in_packet && u_dut.ld_look &&
          u_dut.ld_tag_equal && ctl_desc_valid && u_dut.ld_free_any;
      if (first_wait_q && s_chn_tvalid && !s_chn_tready && !in_packet && u_dut.ld_look &&
          u_dut.ld_tag_equal && ctl_desc_valid && u_dut.ld_free_any) begin
        stalls_first <= stalls_first + 1;
      end
      if (!s_chn_tvalid || s_chn_tready) begin
        automatic int next = beat_idx + ((s_chn_tvalid && s_chn_tready) ? 1 : 0);
        if (next < beat_data.size() && ($urandom_range(0, 99) >= gap_pct)) begin
          s_chn_tvalid <= 1'b1;
          s_chn_tdata  <= beat_data[next];
          s_chn_tuser  <= beat_tag[next];
          s_chn_tlast  <= beat_last[next];
        end else begin
          s_chn_tvalid <= 1'b0;
          s_chn_tdata  <= 'x;
          s_chn_tuser  <= 'x;
          s_chn_tlast  <= 'x;
        end
      end
    end
  end

  // Pairs by slot: the n-th allocation belongs to the n-th slot that loads
  int slot_pair[$];
  int alloc_slot = 0;
  int alloc_count = 0;

  always @(posedge clk) begin
    if (rst_n && ld_alloc != '0) begin
      automatic int s = alloc_slot;
      while (s < n_rec && rec_exp[s][5] == 2) s++;
      if (s >= n_rec) begin
        fail("allocation without a slot that loads");
      end else begin
        while (slot_pair.size() <= s) slot_pair.push_back(-1);
        slot_pair[s] = ld_alloc[1] ? 1 : 0;
        alloc_slot <= s + 1;
      end
      alloc_count <= alloc_count + 1;
    end
  end

  // Inverse: tokens and Gram words in order
  int tok_got = 0;
  int word_got = 0;
  int tok_slot = 0;
  int err_got = 0;
  int tok_pair[int];

  typedef struct {
    int kind;
    int slot;
    int pair;
    int addr;
    int delay;
  } pow_job_t;
  pow_job_t pow_jobs[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      inv_c_ready <= 1'b0;
    end else begin
      inv_c_ready <= ($urandom_range(0, 99) >= inv_stall_pct);
      if (ld_chn_err) err_got <= err_got + 1;
      if (ld_c_valid && inv_c_ready) begin
        if (tok_got >= n_tok) begin
          fail($sformatf("token %0d beyond the %0d expected", tok_got, n_tok));
        end else begin
          automatic int exp[7] = tok_exp[tok_got];
          automatic int got_abort = ld_c_tok[PC_TOK_ABORT_BIT];
          automatic int got_last = ld_c_tok[PC_TOK_LAST_BIT];
          automatic int got_first = ld_c_tok[PC_TOK_FIRST_BIT];
          automatic int got_ncode = ld_c_tok[PC_TOK_NCODE_LSB+:PC_NCODE_W];
          automatic int got_tag = ld_c_tok[PC_TOK_TAG_LSB+:PC_TAG_W];
          automatic int got_k = ld_c_tok[PC_TOK_K_LSB+:8];
          automatic int got_pair = ld_c_tok[PC_TOK_PAIR_BIT];
          if (got_abort != exp[0] || got_last != exp[1] || got_first != exp[2] ||
              got_ncode != exp[3] || got_tag != exp[4] || got_k != exp[5] ||
              int'(ld_c_mask) != exp[6]) begin
            fail($sformatf(
                 "token %0d: abort %0d last %0d first %0d ncode %0d tag %0d k %0d mask %02x, expected %0d %0d %0d %0d %0d %0d %02x",
                 tok_got, got_abort, got_last, got_first, got_ncode, got_tag, got_k, ld_c_mask,
                 exp[0], exp[1], exp[2], exp[3], exp[4], exp[5], exp[6]));
          end
          if (tok_pair.exists(tok_slot) && tok_pair[tok_slot] != got_pair) begin
            fail($sformatf("token %0d: pair %0d, the slot's earlier tokens had the other", tok_got,
                           got_pair));
          end
          tok_pair[tok_slot] = got_pair;
          if (!got_abort) begin
            if (word_got >= n_word) begin
              fail("Gram word beyond those expected");
            end else if (ld_c_word !== word_exp[word_got]) begin
              fail($sformatf("Gram word %0d (tag %0d k %0d):\n got %h\n exp %h", word_got, got_tag,
                             got_k, ld_c_word, word_exp[word_got]));
            end
            word_got <= word_got + 1;
            if (rec_exp[tok_slot][5] != 2) begin
              for (int r = 0; r < PC_NGRP; r++) begin
                pow_jobs.push_back('{0, tok_slot, got_pair, 8 * got_k + r, 0});
              end
            end
          end
          // A skipped slot's abort ends it without a release
          if (got_abort || got_last) begin
            pow_jobs.push_back('{(got_abort && got_first) ? 2 : 1, tok_slot, got_pair, 0,
                                 $urandom_range(0, release_delay)});
            tok_slot <= tok_slot + 1;
          end
        end
        tok_got <= tok_got + 1;
      end
    end
  end

  // Power pass: reads the rows of every Gram word taken, then ends the slot
  int pow_pending_addr = -1;
  int pow_pending_slot = 0;
  int pow_wait = 0;
  int prep_slots = 0;
  logic pow_rd_q[PC_RD_LAT];
  int pow_rd_slot_q[PC_RD_LAT];
  int pow_rd_addr_q[PC_RD_LAT];
  int pow_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pow_h_req <= 1'b0;
      pow_prep_done <= '0;
      for (int i = 0; i < PC_RD_LAT; i++) pow_rd_q[i] <= 1'b0;
    end else begin
      pow_prep_done <= '0;
      pow_rd_q[0] <= pow_h_req && ld_h_gnt;
      pow_rd_slot_q[0] <= pow_pending_slot;
      pow_rd_addr_q[0] <= int'(pow_h_addr);
      for (int i = 1; i < PC_RD_LAT; i++) begin
        pow_rd_q[i] <= pow_rd_q[i-1];
        pow_rd_slot_q[i] <= pow_rd_slot_q[i-1];
        pow_rd_addr_q[i] <= pow_rd_addr_q[i-1];
      end
      if (pow_rd_q[PC_RD_LAT-1]) begin
        automatic int pkt = rec_exp[pow_rd_slot_q[PC_RD_LAT-1]][6];
        pow_reads <= pow_reads + 1;
        if (ld_h_pow_rdata !== exp_row(pkt, pow_rd_addr_q[PC_RD_LAT-1])) begin
          fail($sformatf("power read of slot %0d row %0d wrong", pow_rd_slot_q[PC_RD_LAT-1],
                         pow_rd_addr_q[PC_RD_LAT-1]));
        end
      end
      if (pow_h_req && !ld_h_gnt) begin
        // Request held until granted
      end else if (pow_wait > 0) begin
        pow_h_req <= 1'b0;
        pow_wait  <= pow_wait - 1;
      end else if (pow_jobs.size() > 0) begin
        automatic pow_job_t job = pow_jobs.pop_front();
        if (job.kind == 0) begin
          pow_h_req <= 1'b1;
          pow_h_pair <= job.pair[0];
          pow_h_addr <= PC_HADDR_W'(job.addr);
          pow_pending_slot <= job.slot;
        end else begin
          pow_h_req <= 1'b0;
          pow_prep_done[job.pair] <= (job.kind == 1);
          prep_slots <= prep_slots + 1;
          pow_wait <= job.delay;
        end
      end else begin
        pow_h_req <= 1'b0;
      end
    end
  end

  // Symbols and antennas: take the records, read rows of the pair in use and
  // release it. A skipped slot's release names the pair its record carries.
  int rec_got = 0;
  int use_slot = 0;
  int ant_state = 0;
  int ant_addr = 0;
  int ant_rows = 0;
  int ant_wait = 0;
  int ant_reads = 0;
  int rec_pair[$];
  logic ant_rd_q[PC_RD_LAT];
  int ant_rd_slot_q[PC_RD_LAT];
  int ant_rd_addr_q[PC_RD_LAT];

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_slot_ready <= 1'b0;
    end else begin
      // Like the symbols unit, the next record is taken once the slot
      // before has been released
      sym_slot_ready <= ($urandom_range(0, 99) >= sym_stall_pct) && (rec_got == use_slot) &&
          !(ld_slot_valid && sym_slot_ready);
      if (ld_slot_valid && sym_slot_ready) begin
        if (rec_got >= n_rec) begin
          fail("slot record beyond those expected");
        end else begin
          automatic int exp[7] = rec_exp[rec_got];
          automatic int got_pair = ld_slot[PC_SLOT_PAIR_BIT];
          if (ld_slot[PC_SLOT_ERASED_BIT] != exp[0] || ld_slot[PC_SLOT_MASK_LSB+:PC_MASK_W] != exp[1] ||
              ld_slot[PC_SLOT_BLOCKS_LSB+:PC_BLK_W] != exp[2] ||
              ld_slot[PC_SLOT_NCODE_LSB+:PC_NCODE_W] != exp[3] ||
              ld_slot[PC_SLOT_TAG_LSB+:PC_TAG_W] != exp[4]) begin
            fail($sformatf("record %0d: %05x, expected erased %0d mask %02x blocks %0d ncode %0d tag %0d",
                           rec_got, ld_slot, exp[0], exp[1], exp[2], exp[3], exp[4]));
          end
          rec_pair.push_back(got_pair);
        end
        rec_got <= rec_got + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ant_h_req <= 1'b0;
      ant_use_done <= '0;
      for (int i = 0; i < PC_RD_LAT; i++) ant_rd_q[i] <= 1'b0;
    end else begin
      ant_use_done <= '0;
      ant_h_req <= 1'b0;
      ant_rd_q[0] <= ant_h_req;
      ant_rd_slot_q[0] <= use_slot;
      ant_rd_addr_q[0] <= int'(ant_h_addr);
      for (int i = 1; i < PC_RD_LAT; i++) begin
        ant_rd_q[i] <= ant_rd_q[i-1];
        ant_rd_slot_q[i] <= ant_rd_slot_q[i-1];
        ant_rd_addr_q[i] <= ant_rd_addr_q[i-1];
      end
      if (ant_rd_q[PC_RD_LAT-1]) begin
        automatic int pkt = rec_exp[ant_rd_slot_q[PC_RD_LAT-1]][6];
        ant_reads <= ant_reads + 1;
        if (ld_h_ant_rdata !== exp_row(pkt, ant_rd_addr_q[PC_RD_LAT-1])) begin
          fail($sformatf("antenna read of slot %0d row %0d wrong", ant_rd_slot_q[PC_RD_LAT-1],
                         ant_rd_addr_q[PC_RD_LAT-1]));
        end
      end
      case (ant_state)
        0: begin
          if (use_slot < rec_pair.size()) begin
            if (rec_exp[use_slot][5] != 0) begin
              ant_wait  <= $urandom_range(0, release_delay);
              ant_state <= 2;
            end else if (prep_slots > use_slot) begin
              ant_rows  <= 8 * (64 << rec_exp[use_slot][3]);
              ant_addr  <= 0;
              ant_state <= 1;
            end
          end
        end
        1: begin
          // Every row in order, in random runs
          if ($urandom_range(0, 3) != 0) begin
            ant_h_req  <= 1'b1;
            ant_h_pair <= rec_pair[use_slot][0];
            ant_h_addr <= PC_HADDR_W'(ant_addr);
            if (ant_addr + 1 >= ant_rows) begin
              ant_wait  <= $urandom_range(0, release_delay);
              ant_state <= 2;
            end
            ant_addr <= ant_addr + 1;
          end
        end
        default: begin
          if (ant_wait > 0) begin
            ant_wait <= ant_wait - 1;
          end else if (!ant_h_req && !ant_rd_q[0] && !ant_rd_q[PC_RD_LAT-1]) begin
            ant_use_done[rec_pair[use_slot]] <= 1'b1;
            use_slot <= use_slot + 1;
            ant_state <= 0;
          end
        end
      endcase
    end
  end

  // Corners reached
  int cov_slotq_full = 0;
  int cov_tokq_full = 0;
  int cov_words_held = 0;
  int cov_skip_release = 0;
  int cov_erase_in_flight = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!u_dut.ld_slotq_in_ready) cov_slotq_full <= cov_slotq_full + 1;
      if (!u_dut.ld_tokq_in_ready) cov_tokq_full <= cov_tokq_full + 1;
      if (u_dut.ld_ctok_q == 2) cov_words_held <= cov_words_held + 1;
      if (ant_use_done != '0 && !u_dut.ld_use_owned) cov_skip_release <= cov_skip_release + 1;
      if (u_dut.ld_erase && (u_dut.ld_gram_busy || u_dut.ld_norm_busy)) begin
        cov_erase_in_flight <= cov_erase_in_flight + 1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("inv_stall=%d", inv_stall_pct)) inv_stall_pct = 0;
    if (!$value$plusargs("sym_stall=%d", sym_stall_pct)) sym_stall_pct = 0;
    if (!$value$plusargs("release=%d", release_delay)) release_delay = 10;
    rate_mode = $test$plusargs("rate");
    void'($urandom(seed));
    load_vectors();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (tok_got == n_tok && rec_got == n_rec && use_slot == n_rec && prep_slots == n_rec &&
            beat_idx == beat_data.size() && pow_jobs.size() == 0);
      begin
        repeat (TIMEOUT) @(posedge clk);
        fail($sformatf("watchdog: %0d/%0d beats, %0d/%0d tokens, %0d/%0d records, %0d released",
                       beat_idx, beat_data.size(), tok_got, n_tok, rec_got, n_rec, use_slot));
      end
    join_any
    repeat (20) @(posedge clk);
    if (word_got != n_word) fail($sformatf("%0d Gram words, expected %0d", word_got, n_word));
    if (err_got != n_err) fail($sformatf("%0d channel errors, expected %0d", err_got, n_err));
    for (int s = 0; s < n_rec && s < rec_pair.size(); s++) begin
      if (rec_exp[s][5] != 2) begin
        if (s >= slot_pair.size() || slot_pair[s] != rec_pair[s] ||
            (tok_pair.exists(s) && tok_pair[s] != rec_pair[s])) begin
          fail($sformatf("slot %0d: allocated, token and record pairs differ", s));
        end
      end
    end
    if (u_dut.ld_prep_q != '0 || u_dut.ld_use_q != '0) fail("a pair is still busy at the end");
    if (rate_mode && stalls_mid != 0) fail($sformatf("%0d stalls inside packets", stalls_mid));
    if (rate_mode && stalls_first != 0) begin
      fail($sformatf("%0d stalls of a first beat with its descriptor queued and a pair free",
                     stalls_first));
    end
    if ($test$plusargs("expect_full") && (cov_slotq_full == 0 || cov_tokq_full == 0)) begin
      fail("the record and token queues were never full");
    end
    $display(
        "[tb] cycles with the record queue full %0d, token queue full %0d, two Gram words held %0d; skipped releases %0d; erases with Gram sums in flight %0d",
        cov_slotq_full, cov_tokq_full, cov_words_held, cov_skip_release, cov_erase_in_flight);
    if (errors != 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display(
          "PASS: %0d beats, %0d tokens, %0d Gram words bit-exact, %0d slots, %0d errors counted, %0d power and %0d antenna row reads, %0d stalls inside packets",
          beat_idx, tok_got, word_got, rec_got, err_got, pow_reads, ant_reads, stalls_mid);
    end
    $finish;
  end

endmodule
