// Symbols and antennas units together, with the loader, power unit, A buffers
// and H planes stood in for by the testbench
module bz_pc_sym_tb;
  `include "bz_pc_defs.vh"

  localparam int TIMEOUT = 3000000;
  localparam int MAX_SLOTS = 64;
  localparam int MAX_BEATS = 200000;
  localparam int MAX_OUT = 400000;
  localparam int LATENCY_MAX = 150;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Symbol stream
  logic s_sym_tvalid = 1'b0;
  logic s_sym_tready;
  logic [PC_AXIS_W-1:0] s_sym_tdata = '0;
  logic [PC_SYM_TUSER_W-1:0] s_sym_tuser = '0;
  logic s_sym_tlast = 1'b0;

  // Slot records
  logic ld_slot_valid;
  logic sym_slot_ready;
  logic [PC_SLOT_W-1:0] ld_slot;

  logic [PC_NPAIR-1:0] pow_beta_ready = '0;
  logic [PC_BM_W-1:0] pow_bm[PC_NPAIR];
  logic [PC_BE_W-1:0] pow_be[PC_NPAIR];

  logic sym_a_req;
  logic sym_a_pair;
  logic [PC_AADDR_W-1:0] sym_a_addr;
  logic [PC_AWORD_W-1:0] inv_a_sym_rdata;

  logic sym_u_valid;
  logic ant_u_ready;
  logic [PC_UVEC_W-1:0] sym_u;
  logic [PC_F_W-1:0] sym_u_f;
  logic [PC_LOG2NMAX-1:0] sym_u_k;
  logic [PC_NCODE_W-1:0] sym_u_ncode;
  logic sym_u_pair;
  logic [PC_TAG_W-1:0] sym_u_tag;
  logic [PC_BLK_W-1:0] sym_u_block;
  logic sym_u_zero;
  logic sym_u_erased_all;
  logic sym_u_erased_last;
  logic sym_u_release;
  logic sym_err;
  logic sym_skip;
  logic [PC_BLK_W-1:0] sym_skip_count;

  logic ant_h_req;
  logic ant_h_pair;
  logic [PC_HADDR_W-1:0] ant_h_addr;
  logic [PC_HROW_W-1:0] ld_h_ant_rdata;

  logic m_ant_tvalid;
  logic m_ant_tready = 1'b0;
  logic [PC_AXIS_W-1:0] m_ant_tdata;
  logic [PC_ANT_TUSER_W-1:0] m_ant_tuser;
  logic m_ant_tlast;
  logic [4:0] ant_sat_count;
  logic ant_block_done;
  logic [PC_NPAIR-1:0] ant_use_done;

  bz_pc_sym u_sym (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_sym_tvalid     (s_sym_tvalid),
      .s_sym_tready     (s_sym_tready),
      .s_sym_tdata      (s_sym_tdata),
      .s_sym_tuser      (s_sym_tuser),
      .s_sym_tlast      (s_sym_tlast),
      .ld_slot_valid    (ld_slot_valid),
      .sym_slot_ready   (sym_slot_ready),
      .ld_slot          (ld_slot),
      .pow_beta_ready   (pow_beta_ready),
      .pow_bm0          (pow_bm[0]),
      .pow_be0          (pow_be[0]),
      .pow_bm1          (pow_bm[1]),
      .pow_be1          (pow_be[1]),
      .sym_a_req        (sym_a_req),
      .sym_a_pair       (sym_a_pair),
      .sym_a_addr       (sym_a_addr),
      .inv_a_sym_rdata  (inv_a_sym_rdata),
      .sym_u_valid      (sym_u_valid),
      .ant_u_ready      (ant_u_ready),
      .sym_u            (sym_u),
      .sym_u_f          (sym_u_f),
      .sym_u_k          (sym_u_k),
      .sym_u_ncode      (sym_u_ncode),
      .sym_u_pair       (sym_u_pair),
      .sym_u_tag        (sym_u_tag),
      .sym_u_block      (sym_u_block),
      .sym_u_zero       (sym_u_zero),
      .sym_u_erased_all (sym_u_erased_all),
      .sym_u_erased_last(sym_u_erased_last),
      .sym_u_release    (sym_u_release),
      .sym_err          (sym_err),
      .sym_skip         (sym_skip),
      .sym_skip_count   (sym_skip_count)
  );

  bz_pc_ant u_ant (
      .clk              (clk),
      .rst_n            (rst_n),
      .sym_u_valid      (sym_u_valid),
      .ant_u_ready      (ant_u_ready),
      .sym_u            (sym_u),
      .sym_u_f          (sym_u_f),
      .sym_u_k          (sym_u_k),
      .sym_u_ncode      (sym_u_ncode),
      .sym_u_pair       (sym_u_pair),
      .sym_u_tag        (sym_u_tag),
      .sym_u_block      (sym_u_block),
      .sym_u_zero       (sym_u_zero),
      .sym_u_erased_all (sym_u_erased_all),
      .sym_u_erased_last(sym_u_erased_last),
      .sym_u_release    (sym_u_release),
      .ant_h_req        (ant_h_req),
      .ant_h_pair       (ant_h_pair),
      .ant_h_addr       (ant_h_addr),
      .ld_h_ant_rdata   (ld_h_ant_rdata),
      .m_ant_tvalid     (m_ant_tvalid),
      .m_ant_tready     (m_ant_tready),
      .m_ant_tdata      (m_ant_tdata),
      .m_ant_tuser      (m_ant_tuser),
      .m_ant_tlast      (m_ant_tlast),
      .ant_sat_count    (ant_sat_count),
      .ant_block_done   (ant_block_done),
      .ant_use_done     (ant_use_done)
  );

  // Vectors
  string vecdir;
  int stall_pct = 0;
  int check_latency = 0;
  int check_rate = 0;
  int slot_count;
  int slot_erased[MAX_SLOTS];
  int slot_pair[MAX_SLOTS];
  int slot_mask[MAX_SLOTS];
  int slot_blocks[MAX_SLOTS];
  int slot_ncode[MAX_SLOTS];
  int slot_tag[MAX_SLOTS];
  int slot_bm[MAX_SLOTS];
  int slot_be[MAX_SLOTS];
  int slot_delay[MAX_SLOTS];
  int beat_count;
  int beat_gap[MAX_BEATS];
  logic beat_last[MAX_BEATS];
  logic [PC_SYM_TUSER_W-1:0] beat_user[MAX_BEATS];
  logic [PC_AXIS_W-1:0] beat_data[MAX_BEATS];
  int exp_count;
  logic exp_last[MAX_OUT];
  logic [PC_ANT_TUSER_W-1:0] exp_user[MAX_OUT];
  logic [PC_AXIS_W-1:0] exp_data[MAX_OUT];
  int rel_count;
  int rel_pair[MAX_SLOTS];
  int rel_cum[MAX_SLOTS];
  int exp_err;
  int exp_skip;
  int exp_sat;
  int exp_blocks;

  task automatic load();
    int fd;
    int code;
    int total_slots;
    string line;
    if (!$value$plusargs("vecdir=%s", vecdir)) $fatal(1, "no +vecdir");
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("check_latency=%d", check_latency));
    void'($value$plusargs("check_rate=%d", check_rate));

    fd = $fopen({vecdir, "/slots.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open slots.txt");
    slot_count = 0;
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d\n",
        slot_erased[slot_count],
        slot_pair[slot_count],
        slot_mask[slot_count],
        slot_blocks[slot_count],
        slot_ncode[slot_count],
        slot_tag[slot_count],
        slot_bm[slot_count],
        slot_be[slot_count],
        slot_delay[slot_count]
    ) == 9)
      slot_count++;
    $fclose(fd);

    fd = $fopen({vecdir, "/stream.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stream.txt");
    beat_count = 0;
    while ($fscanf(
        fd,
        "%d %d %h %h\n",
        beat_gap[beat_count],
        beat_last[beat_count],
        beat_user[beat_count],
        beat_data[beat_count]
    ) == 4)
      beat_count++;
    $fclose(fd);

    fd = $fopen({vecdir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expected.txt");
    exp_count = 0;
    while ($fscanf(
        fd, "%d %h %h\n", exp_last[exp_count], exp_user[exp_count], exp_data[exp_count]
    ) == 3)
      exp_count++;
    $fclose(fd);

    fd = $fopen({vecdir, "/releases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open releases.txt");
    rel_count = 0;
    while ($fscanf(fd, "%d %d\n", rel_pair[rel_count], rel_cum[rel_count]) == 2) rel_count++;
    $fclose(fd);

    fd = $fopen({vecdir, "/totals.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open totals.txt");
    code = $fscanf(fd, "%d %d %d %d %d\n", exp_err, exp_skip, exp_sat, exp_blocks, total_slots);
    $fclose(fd);
    if (code != 5 || total_slots != slot_count || slot_count == 0 || beat_count == 0) begin
      $fatal(1, "bad vectors: %0d slots, %0d beats", slot_count, beat_count);
    end
  endtask

  // A buffers and H planes, read with the fixed latency
  logic [PC_AWORD_W-1:0] a_mem0[PC_NMAX];
  logic [PC_AWORD_W-1:0] a_mem1[PC_NMAX];
  logic [PC_HROW_W-1:0] h_mem0[PC_NMAX*PC_NGRP];
  logic [PC_HROW_W-1:0] h_mem1[PC_NMAX*PC_NGRP];
  logic [PC_AWORD_W-1:0] a_pipe[PC_RD_LAT];
  logic [PC_HROW_W-1:0] h_pipe[PC_RD_LAT];

  always @(posedge clk) begin
    a_pipe[0] <= sym_a_req ? (sym_a_pair ? a_mem1[sym_a_addr] : a_mem0[sym_a_addr]) : 'x;
    h_pipe[0] <= ant_h_req ? (ant_h_pair ? h_mem1[ant_h_addr] : h_mem0[ant_h_addr]) : 'x;
    for (int i = 1; i < PC_RD_LAT; i++) begin
      a_pipe[i] <= a_pipe[i-1];
      h_pipe[i] <= h_pipe[i-1];
    end
  end

  assign inv_a_sym_rdata = a_pipe[PC_RD_LAT-1];
  assign ld_h_ant_rdata  = h_pipe[PC_RD_LAT-1];

  // Loader and power unit: a slot takes its pair once the pair is free,
  // and a loaded slot's beta is ready some cycles after its record
  int errors = 0;
  logic [PC_NPAIR-1:0] owned = '0;
  logic [PC_SLOT_W-1:0] rec_q[$];
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  assign ld_slot_valid = rec_q.size() != 0;
  assign ld_slot = rec_q.size() != 0 ? rec_q[0] : '0;

  // Reset falls before the first clock edge, so a random start state is
  // cleared as it would be in hardware
  initial begin
    #0.5 rst_n = 1'b0;
    load();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int j = 0; j < slot_count; j++) begin
      int p;
      p = slot_pair[j];
      while (owned[p]) @(posedge clk);
      if (!slot_erased[j]) begin
        if (p == 0) begin
          $readmemh($sformatf("%s/a_%0d.hex", vecdir, j), a_mem0);
          $readmemh($sformatf("%s/h_%0d.hex", vecdir, j), h_mem0);
        end else begin
          $readmemh($sformatf("%s/a_%0d.hex", vecdir, j), a_mem1);
          $readmemh($sformatf("%s/h_%0d.hex", vecdir, j), h_mem1);
        end
        pow_bm[p] <= slot_bm[j][PC_BM_W-1:0];
        pow_be[p] <= slot_be[j][PC_BE_W-1:0];
      end
      owned[p] = 1'b1;
      rec_q.push_back({
                      slot_erased[j][0],
                      p[0],
                      slot_mask[j][PC_MASK_W-1:0],
                      slot_blocks[j][PC_BLK_W-1:0],
                      slot_ncode[j][PC_NCODE_W-1:0],
                      slot_tag[j][PC_TAG_W-1:0]
                      });
      if (!slot_erased[j]) begin
        fork
          automatic int fp = p;
          automatic int fd = slot_delay[j];
          begin
            repeat (fd) @(posedge clk);
            pow_beta_ready[fp] <= 1'b1;
          end
        join_none
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ld_slot_valid && sym_slot_ready) void'(rec_q.pop_front());
  end

  // Releases, in slot order and after every earlier beat
  int rel_seen = 0;
  int out_idx = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PC_NPAIR; p++) begin
        if (ant_use_done[p]) begin
          if (!owned[p]) begin
            errors++;
            $error("release of pair %0d, which no slot owns", p);
          end
          if (rel_seen >= rel_count) begin
            errors++;
            $error("release %0d of pair %0d beyond the expected %0d", rel_seen, p, rel_count);
          end else if (rel_pair[rel_seen] != p || rel_cum[rel_seen] != out_idx) begin
            errors++;
            $error("release %0d: pair %0d after %0d beats, expected pair %0d after %0d beats",
                   rel_seen, p, out_idx, rel_pair[rel_seen], rel_cum[rel_seen]);
          end
          rel_seen++;
          owned[p] = 1'b0;
          pow_beta_ready[p] <= 1'b0;
        end
      end
    end
  end

  // Reads only of pairs whose slot holds them with beta ready
  always @(posedge clk) begin
    if (rst_n) begin
      if (sym_a_req && !(owned[sym_a_pair] && pow_beta_ready[sym_a_pair])) begin
        errors++;
        $error("A read of pair %0d without its slot", sym_a_pair);
      end
      if (ant_h_req && !(owned[ant_h_pair] && pow_beta_ready[ant_h_pair])) begin
        errors++;
        $error("H read of pair %0d without its slot", ant_h_pair);
      end
    end
  end

  // Symbol driver
  logic sent_all = 1'b0;
  int pkt_end_cycle[$];
  int stall_cycles = 0;

  initial begin
    @(posedge rst_n);
    repeat (3) @(posedge clk);
    for (int i = 0; i < beat_count; i++) begin
      s_sym_tvalid <= 1'b0;
      repeat (beat_gap[i]) @(posedge clk);
      s_sym_tvalid <= 1'b1;
      s_sym_tdata  <= beat_data[i];
      s_sym_tuser  <= beat_user[i];
      s_sym_tlast  <= beat_last[i];
      @(posedge clk);
      while (!s_sym_tready) begin
        // the very first beat may meet the first slot's record on its way
        if (i > 0) stall_cycles++;
        @(posedge clk);
      end
      if (beat_last[i]) pkt_end_cycle.push_back(cycle);
    end
    s_sym_tvalid <= 1'b0;
    sent_all <= 1'b1;
  end

  // Sink and monitor
  int err_seen = 0;
  int skip_seen = 0;
  int sat_seen = 0;
  int blocks_seen = 0;
  int latency_max = 0;
  logic [PC_AXIS_W+PC_ANT_TUSER_W:0] held;
  logic held_valid = 1'b0;

  always @(posedge clk) begin
    m_ant_tready <= ($urandom_range(99) >= stall_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (sym_err) err_seen++;
      if (sym_skip) skip_seen += sym_skip_count;
      sat_seen += ant_sat_count;
      if (ant_block_done) blocks_seen++;

      if (held_valid && (!m_ant_tvalid || {m_ant_tlast, m_ant_tuser, m_ant_tdata} !== held)) begin
        errors++;
        $error("m_ant changed under backpressure at output beat %0d", out_idx);
      end
      held_valid <= m_ant_tvalid && !m_ant_tready;
      held <= {m_ant_tlast, m_ant_tuser, m_ant_tdata};

      if (m_ant_tvalid && m_ant_tready) begin
        if (out_idx >= exp_count) begin
          errors++;
          $error("output beat %0d beyond the expected %0d", out_idx, exp_count);
        end else if (m_ant_tdata !== exp_data[out_idx] || m_ant_tuser !== exp_user[out_idx] ||
                     m_ant_tlast !== exp_last[out_idx]) begin
          errors++;
          if (errors < 20) begin
            $error(
                "output beat %0d (k %0d, g %0d): tuser %03h last %0d data %064h, expected %03h %0d %064h",
                out_idx, (out_idx >> 3), out_idx & 7, m_ant_tuser, m_ant_tlast, m_ant_tdata,
                exp_user[out_idx], exp_last[out_idx], exp_data[out_idx]);
          end
        end
        if (m_ant_tlast && check_latency != 0) begin
          if (pkt_end_cycle.size() == 0) begin
            errors++;
            $error("block end at output beat %0d before its last symbol", out_idx);
          end else begin
            int lat;
            lat = cycle - pkt_end_cycle.pop_front();
            if (lat > latency_max) latency_max = lat;
            if (lat > LATENCY_MAX) begin
              errors++;
              $error("block ending at output beat %0d: %0d cycles after its last symbol", out_idx,
                     lat);
            end
          end
        end
        out_idx++;
      end
    end
  end

  initial begin
    @(posedge rst_n);
    fork
      wait (sent_all && out_idx == exp_count && rel_seen == rel_count);
      begin
        repeat (TIMEOUT) @(posedge clk);
        $error("watchdog: %0d of %0d output beats, %0d of %0d releases", out_idx, exp_count,
               rel_seen, rel_count);
        errors++;
      end
    join_any
    repeat (200) @(posedge clk);
    if (out_idx != exp_count) begin
      errors++;
      $error("%0d output beats, expected %0d", out_idx, exp_count);
    end
    if (rel_seen != rel_count) begin
      errors++;
      $error("%0d releases, expected %0d", rel_seen, rel_count);
    end
    if (err_seen != exp_err || skip_seen != exp_skip || sat_seen != exp_sat || blocks_seen != exp_blocks) begin
      errors++;
      $error("events: errors %0d skips %0d saturations %0d blocks %0d, expected %0d %0d %0d %0d",
             err_seen, skip_seen, sat_seen, blocks_seen, exp_err, exp_skip, exp_sat, exp_blocks);
    end
    if (check_rate != 0 && stall_cycles != 0) begin
      errors++;
      $error("symbol stream held back for %0d cycles", stall_cycles);
    end
    if (errors != 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display(
          "PASS: %0d output beats, %0d blocks, %0d releases, %0d saturations, %0d framing errors",
          out_idx, blocks_seen, rel_seen, sat_seen, err_seen);
      if (check_latency != 0) $display("largest block latency %0d cycles", latency_max);
    end
    $finish;
  end

endmodule
