// Top-level testbench of the channel estimator
`timescale 1ns / 1ps

module bz_ce_tb;

  `include "bz_ce_regs.vh"

  localparam int QueueDepth = 4;
  localparam int PollGap = 8;
  localparam int QueuePollGap = 16;
  localparam int DrainSettle = 300;
  localparam realtime ClockPeriod = 2.083;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // The pilot source goes idle only once the estimator is in reset, so beats
  // are still offered in the cycles between the fall of rst_n and edge A.
  logic source_rst_n = 1'b1;

  // 480 MHz
  always begin
    #1.042 clk = 1'b1;
    #1.041 clk = 1'b0;
  end

  // DUT ports
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
  logic         s_pil_tvalid;
  logic         s_pil_tready;
  logic [255:0] s_pil_tdata;
  logic [  7:0] s_pil_tuser;
  logic         s_pil_tlast;
  logic         m_chn_tvalid;
  logic         m_chn_tready;
  logic [255:0] m_chn_tdata;
  logic [  3:0] m_chn_tuser;
  logic         m_chn_tlast;

  bz_ce_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .s_pil_tvalid(s_pil_tvalid),
      .s_pil_tready(s_pil_tready),
      .s_pil_tdata (s_pil_tdata),
      .s_pil_tuser (s_pil_tuser),
      .s_pil_tlast (s_pil_tlast),
      .m_chn_tvalid(m_chn_tvalid),
      .m_chn_tready(m_chn_tready),
      .m_chn_tdata (m_chn_tdata),
      .m_chn_tuser (m_chn_tuser),
      .m_chn_tlast (m_chn_tlast)
  );

  // bus-functional models
  bz_tb_apb_master u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  bz_ce_tb_pil_src u_pil (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_pil_tvalid),
      .tready(s_pil_tready),
      .tdata (s_pil_tdata),
      .tuser (s_pil_tuser),
      .tlast (s_pil_tlast)
  );

  bz_ce_tb_chn_sink u_sink (
      .clk   (clk),
      .tvalid(m_chn_tvalid),
      .tready(m_chn_tready)
  );

  bz_ce_tb_sb u_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_chn_tvalid),
      .tready(m_chn_tready),
      .tdata (m_chn_tdata),
      .tuser (m_chn_tuser),
      .tlast (m_chn_tlast)
  );

  // Ports quiet from edge A to edge R and changing only at rising edges. The
  // input buffer is empty after a reset, so s_pil_tready is high at the
  // edge after R.
  bz_tb_reset_mon #(
      .Width(3),
      .Names("irq s_pil_tready m_chn_tvalid"),
      .ReadyAfterRelease(3'b010)
  ) u_reset_mon (
      .clk       (clk),
      .rst_n     (rst_n),
      .pready    (pready),
      .handshakes({irq, s_pil_tready, m_chn_tvalid}),
      .pslverr   (pslverr)
  );

  // run settings
  string   case_dir;
  string   case_name;
  string   sink_mode;
  int      seed = 1;
  int      ready_pct = 70;
  int      cycle_limit = 0;
  int      idle_limit = 200000;
  int      reset_start = -1;
  int      power_reset_edges = 0;
  int      max_latency = 0;
  int      max_noise_latency = 0;
  int      max_pil_stall = -1;

  // script
  string   script_line            [ $];
  int      script_number          [ $];
  int      pc = 0;
  int      prestarted = -1;

  // progress
  int      errors = 0;
  int      cycle = 0;
  int      idle_cycles = 0;
  int      accepted = 0;
  int      resets = 0;
  int      checks = 0;
  int      pushes = 0;
  int      packets_done = 0;
  bit      slots_done_known = 1;
  bit      status_hold = 0;
  bit      reader_busy = 0;
  bit      apb_busy = 0;
  bit      case_done = 0;
  realtime release_time;

  // latency and backpressure, by slot tag
  int      pil_end                [16];
  bit      pil_first = 1;
  int      chn_packet_beats = 0;
  int      pil_stall = 0;
  int      pil_first_wait = 0;
  int      latency_max = -1;
  int      latency_count = 0;
  int      noise_latency_max = -1;

  task automatic check(input bit condition, input string text);
    if (!condition) begin
      errors++;
      $error("[tb] case %s: %s", case_name, text);
    end
  endtask

  // cycle count and idle watchdog
  always @(posedge clk) begin
    cycle++;
    if ((s_pil_tvalid && s_pil_tready) || (m_chn_tvalid && m_chn_tready)) idle_cycles = 0;
    else idle_cycles++;
    if (rst_n && m_chn_tvalid && m_chn_tready && m_chn_tlast) packets_done++;
  end

  // A slot's latency runs from its last pilot beat to its last channel beat.
  // Erase packets and slots whose pilots were not seen are left out.
  always @(posedge clk) begin
    if (!rst_n) begin
      pil_first = 1;
      chn_packet_beats = 0;
      foreach (pil_end[i]) pil_end[i] = -1;
    end else begin
      if (s_pil_tvalid && !s_pil_tready) begin
        if (pil_first) pil_first_wait++;
        else pil_stall++;
      end
      if (s_pil_tvalid && s_pil_tready) begin
        pil_first = s_pil_tlast;
        if (s_pil_tlast && s_pil_tuser[3:0] == 4'd1) pil_end[s_pil_tuser[7:4]] = cycle;
      end
      if (m_chn_tvalid && m_chn_tready) begin
        if (m_chn_tlast && chn_packet_beats > 0 && pil_end[m_chn_tuser] >= 0) begin
          latency_count++;
          if (cycle - pil_end[m_chn_tuser] > latency_max)
            latency_max = cycle - pil_end[m_chn_tuser];
        end
        chn_packet_beats = m_chn_tlast ? 0 : chn_packet_beats + 1;
      end
    end
  end


  // case files
  import bz_tb_text_pkg::split_line;

  function automatic bit reset_line(input int index);
    string words[$];
    if (index >= script_line.size()) return 0;
    split_line(script_line[index], words);
    return words[0] == "reset";
  endfunction

  task automatic load_script(input string path);
    int fd;
    string line;
    string words[$];
    int number;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[tb] cannot open %s", path);
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      split_line(line, words);
      if (words.size() == 0) continue;
      script_line.push_back(line);
      script_number.push_back(number);
    end
    $fclose(fd);
  endtask

  // register map
  function automatic bit listed(input logic [11:0] addr);
    case (addr)
      CE_R_ID, CE_R_DESC_SIZE, CE_R_DESC_ROOT, CE_R_DESC_WIN, CE_R_DESC_PUSH, CE_R_QUEUE,
          CE_R_STATUS, CE_R_STATUS_POP, CE_R_IRQ_STATUS, CE_R_IRQ_ENABLE, CE_R_ERR_DESC,
          CE_R_ERR_PIL, CE_R_SLOTS_DONE:
      return 1;
      default: return addr >= CE_R_EST_SAT0 && addr <= CE_R_EST_SAT0 + 12'h01C && addr[1:0] == 0;
    endcase
  endfunction

  // One APB access at a time between the script and the status reader
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    while (apb_busy) @(posedge clk);
    apb_busy = 1;
    if (write) u_apb.write(addr, wdata, err);
    else u_apb.read(addr, rdata, err);
    apb_busy = 0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 0);
    logic [31:0] unused;
    bit err;
    apb_access(1, addr, data, unused, err);
    check(err == expect_error, $sformatf(
          "write 0x%03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_error));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 0);
    bit err;
    apb_access(0, addr, 32'h0, data, err);
    check(err == expect_error, $sformatf(
          "read 0x%03h: PSLVERR %0d, expected %0d", addr, err, expect_error));
  endtask

  // QUEUE against the pushes this testbench saw accepted
  task automatic read_queue(output int level);
    logic [31:0] value;
    reg_read(CE_R_QUEUE, value);
    level = int'(value[2:0]);
    check(level <= QueueDepth, $sformatf("QUEUE level %0d", level));
    check(value[16] == (level == QueueDepth), $sformatf(
          "QUEUE full bit %0d with level %0d", value[16], level));
    check(int'(value[7:4]) == accepted % 16, $sformatf(
          "QUEUE next tag %0d after %0d accepted pushes", value[7:4], accepted));
    check(value[3] == 0 && value[15:8] == 0 && value[31:17] == 0, $sformatf(
          "QUEUE reads %08h with a spare bit set", value));
  endtask

  // Status reader: pops the head whenever STATUS shows valid, unless held
  task automatic status_reader();
    logic [31:0] value;
    forever begin
      repeat (PollGap) @(posedge clk);
      if (status_hold) continue;
      reader_busy = 1;
      reg_read(CE_R_STATUS, value);
      if (value[31]) begin
        if (pil_end[value[19:16]] >= 0 && cycle - pil_end[value[19:16]] > noise_latency_max)
          noise_latency_max = cycle - pil_end[value[19:16]];
        u_sb.status_entry(value);
        reg_write(CE_R_STATUS_POP, 32'h1);
      end else begin
        check(value == 32'h0, $sformatf("STATUS reads %08h while empty", value));
      end
      reader_busy = 0;
    end
  endtask

  // script commands
  task automatic do_push(input logic [31:0] size, input logic [31:0] root, input logic [31:0] win,
                         input bit expect_error);
    int level;
    logic [31:0] unused;
    bit err;
    reg_write(CE_R_DESC_SIZE, size);
    reg_write(CE_R_DESC_ROOT, root);
    reg_write(CE_R_DESC_WIN, win);

    // An accepted push waits for room, because the model cannot know when the
    // ingress takes a descriptor.
    if (!expect_error) begin
      read_queue(level);
      while (level >= QueueDepth) begin
        repeat (QueuePollGap) @(posedge clk);
        read_queue(level);
      end
    end

    apb_access(1, CE_R_DESC_PUSH, 32'h1, unused, err);
    check(err == expect_error, $sformatf(
          "push %08h %08h %08h: PSLVERR %0d, expected %0d", size, root, win, err, expect_error));
    pushes++;
    if (!err) accepted++;
  endtask

  task automatic do_drain();
    while (!u_sb.complete()) @(posedge clk);
  endtask

  task automatic do_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] value;
    reg_read(addr, value, !listed(addr));
    check(value == expected, $sformatf(
          "check 0x%03h reads %08h, expected %08h", addr, value, expected));
    checks++;
  endtask

  // A refused push through a plain write is the model's to predict, so the
  // PSLVERR of a DESC_PUSH write is not judged here.
  task automatic do_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb_access(1, addr, data, unused, err);
    if (addr == CE_R_SLOTS_DONE) slots_done_known = 0;
    if (addr != CE_R_DESC_PUSH)
      check(err == !listed(addr), $sformatf("write 0x%03h = %08h: PSLVERR %0d", addr, data, err));
    else if (!err) accepted++;
  endtask

  task automatic set_status_hold(input bit value);
    status_hold = value;
    while (reader_busy) @(posedge clk);
  endtask

  task automatic parse_packet(input int index, output logic [7:0] user, output int count,
                              output int cycles);
    string words[$];
    split_line(script_line[index], words);
    if (words.size() != 4 || words[0] != "pkt")
      $fatal(1, "[tb] script line %0d: %s", script_number[index], script_line[index]);
    user   = 8'(words[1].atohex());
    count  = words[2].atoi();
    cycles = words[3].atoi();
  endtask

  // Runs the script up to its end or up to the next reset, which is left for
  // the caller.
  task automatic run_script(output bit reset_pending);
    string words[$];
    logic [7:0] user;
    int count;
    int cycles;
    reset_pending = 0;
    while (pc < script_line.size()) begin
      split_line(script_line[pc], words);
      case (words[0])
        "push": begin
          if (words.size() != 5)
            $fatal(1, "[tb] script line %0d: %s", script_number[pc], script_line[pc]);
          do_push(words[1].atohex(), words[2].atohex(), words[3].atohex(), words[4].atoi() != 0);
        end
        "pkt": begin
          parse_packet(pc, user, count, cycles);
          if (prestarted != pc) u_pil.start(user, count, cycles);
          // A packet followed by a reset is cut by it half way, so that pilot
          // beats still flow when rst_n falls.
          if (reset_line(pc + 1))
            while (u_pil.active && u_pil.packet_sent < count / 2) @(posedge clk);
          else u_pil.wait_done();
        end
        "gap": repeat (words[1].atoi()) @(posedge clk);
        "sink_hold": u_sink.set_hold(words[1].atoi() != 0);
        "status_hold": set_status_hold(words[1].atoi() != 0);
        "drain": do_drain();
        "check": begin
          if (words.size() != 3)
            $fatal(1, "[tb] script line %0d: %s", script_number[pc], script_line[pc]);
          do_check(12'(words[1].atohex()), words[2].atohex());
        end
        "write": begin
          if (words.size() != 3)
            $fatal(1, "[tb] script line %0d: %s", script_number[pc], script_line[pc]);
          do_write(12'(words[1].atohex()), words[2].atohex());
        end
        "reset": begin
          pc++;
          reset_pending = 1;
          return;
        end
        default:
        $fatal(
            1, "[tb] unknown command in script line %0d: %s", script_number[pc], script_line[pc]
        );
      endcase
      pc++;
    end
  endtask

  // The reset falls between clock edges at an offset set by the seed. The
  // estimator runs on up to edge A, the second edge that samples rst_n low,
  // and drops its ready, valid and interrupt outputs just after it.
  task automatic assert_reset();
    @(posedge clk);
    case ($unsigned(
        seed + resets
    ) % 3)
      0: #0.4 rst_n = 1'b0;
      1: #0.9 rst_n = 1'b0;
      default: #1.6 rst_n = 1'b0;
    endcase
    $display("[tb] case %s: reset at cycle %0d, %0d channel beats and %0d status entries seen",
             case_name, cycle, u_sb.chn_seen, u_sb.stat_seen);
    repeat (2) @(posedge clk);
    #0.1;
    source_rst_n = 1'b0;
    check(!pready && !s_pil_tready && !m_chn_tvalid && !irq, $sformatf(
          "just after edge A: pready %0d s_pil_tready %0d m_chn_tvalid %0d irq %0d",
          pready,
          s_pil_tready,
          m_chn_tvalid,
          irq
          ));
    u_sb.reset_marker();
    accepted = 0;
    packets_done = 0;
    slots_done_known = 1;
    resets++;
    repeat (3 + $unsigned(seed) % 4) @(posedge clk);

    // release just after an edge, so a whole cycle follows before E1
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    source_rst_n = 1'b1;
    release_time = $realtime - 0.3;
  endtask

  // In the first cycle after the release, or a cycle or two later as the seed
  // picks, the next pilot packet is offered and ID is read. R is edge 3
  // counted from the release. The read's access phase is extended through R
  // and completes at the edge after R, or has no wait state once R has
  // passed.
  task automatic probe_release();
    logic [7:0] user;
    int count;
    int cycles;
    int next_packet;
    int start_edge;
    int done_edge;
    logic [31:0] value;
    bit err;

    start_edge = reset_start >= 0 ? reset_start : $unsigned(seed) % 3;
    repeat (start_edge) @(posedge clk);
    if (start_edge > 0) #0.3;

    next_packet = -1;
    for (int i = pc; i < script_line.size(); i++)
      if (script_line[i].substr(0, 3) == "pkt ") begin
        next_packet = i;
        break;
      end
    if (next_packet >= 0) begin
      parse_packet(next_packet, user, count, cycles);
      u_pil.start(user, count, cycles);
      prestarted = next_packet;
    end

    apb_access(0, CE_R_ID, 32'h0, value, err);
    done_edge = int'(($realtime - release_time) / ClockPeriod);
    check(!err && value == CE_ID_VALUE, $sformatf(
          "ID read out of reset: %08h, PSLVERR %0d", value, err));
    check(done_edge == (start_edge + 2 > 4 ? start_edge + 2 : 4), $sformatf(
          "ID read started %0d edges after the release completed at edge %0d", start_edge, done_edge
          ));
    $display("[tb] case %s: access started %0d edges after the release completed at edge %0d%s",
             case_name, start_edge, done_edge, next_packet >= 0 ? ", pilot beat offered" : "");
  endtask

  // Script, status reader and resets
  task automatic run_all();
    bit reset_pending;
    forever begin
      fork : reader_thread
        status_reader();
      join_none
      run_script(reset_pending);
      if (!reset_pending) begin
        // the end of the script drains everything
        do_drain();
        repeat (DrainSettle) @(posedge clk);
        set_status_hold(1);
        disable reader_thread;
        break;
      end
      disable reader_thread;
      reader_busy = 0;
      u_apb.abort();
      apb_busy = 0;
      assert_reset();
      probe_release();
    end
    case_done = 1;
  endtask

  task automatic watchdog();
    forever begin
      @(posedge clk);
      if (cycle_limit > 0 && cycle >= cycle_limit) begin
        check(0, $sformatf("not finished within the cycle limit of %0d", cycle_limit));
        break;
      end
      if (idle_cycles >= idle_limit) begin
        check(0, $sformatf("no stream beat for %0d cycles", idle_limit));
        break;
      end
    end
  endtask

  initial begin
    logic [31:0] value;

    // From a random start a flop whose asynchronous reset input is already low
    // sees no falling edge and takes its reset value only at the first clock
    // edge, so the assertions wait until that edge has passed.
    $assertoff(0, u_dut);
    void'($value$plusargs("power_reset_edges=%d", power_reset_edges));
    #0.1 rst_n = 1'b0;
    source_rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1 $asserton(0, u_dut);

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "[tb] +case_dir= is required");
    if (!$value$plusargs("case=%s", case_name)) case_name = case_dir;
    if (!$value$plusargs("sink=%s", sink_mode)) sink_mode = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    void'($value$plusargs("idle_limit=%d", idle_limit));
    void'($value$plusargs("reset_start=%d", reset_start));
    void'($value$plusargs("max_latency=%d", max_latency));
    void'($value$plusargs("max_noise_latency=%d", max_noise_latency));
    void'($value$plusargs("max_pil_stall=%d", max_pil_stall));
    if (sink_mode == "ready") ready_pct = 100;

    load_script({case_dir, "/script.txt"});
    u_reset_mon.block_name = "bz_ce_top";
    u_dut.u_ce_stream_chk.case_name = case_name;
    foreach (script_line[i]) if (reset_line(i)) u_reset_mon.armed = 1;
    u_pil.load({case_dir, "/pilots.txt"});
    u_sb.case_name = case_name;
    u_sb.load_channel({case_dir, "/chn.txt"});
    u_sb.load_status({case_dir, "/status.txt"});
    u_sink.configure(sink_mode, ready_pct, seed * 7 + 3);
    $display(
        "[tb] case %s: %0d script lines, %0d pilot beats, %0d channel beats, %0d status entries, seed %0d, sink %s",
        case_name, script_line.size(), u_pil.beat_data.size(), u_sb.chn_expected_total(),
        u_sb.stat_expected_total(), seed, sink_mode);
    if (cycle_limit <= 0) check(0, "no cycle limit in meta.json");

    // A short power-up reset is held low across exactly that many rising
    // edges, the first of them the edge above.
    if (power_reset_edges > 0) begin
      repeat (power_reset_edges - 1) @(posedge clk);
      $display("[tb] case %s: power-up reset held low across %0d rising edges", case_name,
               power_reset_edges);
    end else begin
      repeat (10) @(posedge clk);
      @(posedge clk);
    end
    #0.3 rst_n = 1'b1;
    source_rst_n = 1'b1;
    cycle = 0;
    idle_cycles = 0;

    fork : main_run
      run_all();
      watchdog();
    join_any
    disable main_run;

    if (case_done) begin
      // STATUS empty once every entry has been popped
      reg_read(CE_R_STATUS, value);
      check(value == 32'h0, $sformatf("STATUS reads %08h after the drain", value));
      reg_read(CE_R_IRQ_STATUS, value);
      check(value[CE_IRQ_STATUS] == 1'b0, $sformatf(
            "IRQ_STATUS reads %02h with the status FIFO empty", value));

      // SLOTS_DONE against the packets seen since the reset, unless the script cleared it
      if (slots_done_known) begin
        reg_read(CE_R_SLOTS_DONE, value);
        check(value == (packets_done > 65535 ? 65535 : packets_done), $sformatf(
              "SLOTS_DONE reads %0d, %0d channel packets ended since the reset", value, packets_done
              ));
      end
    end else begin
      $display("[tb] case %s: stopped at script line %0d of %0d", case_name,
               pc < script_number.size() ? script_number[pc] : -1, script_line.size());
    end
    u_sb.final_check();
    if (u_reset_mon.armed)
      check(u_reset_mon.failures == 0 && u_reset_mon.releases == resets + 1 &&
            u_reset_mon.quiet_edges > 0 && u_reset_mon.changes > 0, $sformatf(
            "%0d port timing failures, %0d releases after %0d resets, %0d edges in reset, %0d output changes",
            u_reset_mon.failures, u_reset_mon.releases, resets, u_reset_mon.quiet_edges,
            u_reset_mon.changes));

    // targets
    $display(
        "[meas] case %s: slot latency %0d cycles at most over %0d slots, status within %0d cycles, pilot stall %0d cycles after first beats, %0d on first beats",
        case_name, latency_max, latency_count, noise_latency_max, pil_stall, pil_first_wait);
    if (max_latency > 0)
      check(latency_count > 0 && latency_max <= max_latency, $sformatf(
            "slot latency %0d cycles over %0d slots, target %0d",
            latency_max,
            latency_count,
            max_latency
            ));
    if (max_noise_latency > 0)
      check(noise_latency_max >= 0 && noise_latency_max <= max_noise_latency, $sformatf(
            "status entry %0d cycles after the last pilot beat, target %0d",
            noise_latency_max,
            max_noise_latency
            ));
    if (max_pil_stall >= 0)
      check(pil_stall + pil_first_wait <= max_pil_stall, $sformatf(
            "pilot backpressure %0d cycles (%0d on first beats), target %0d",
            pil_stall + pil_first_wait, pil_first_wait, max_pil_stall
            ));

    $display(
        "[tb] case %s: %0d cycles, %0d pushes, %0d pilot beats, %0d channel beats, %0d status entries, %0d checks, %0d resets, %0d sink stall cycles",
        case_name, cycle, pushes, u_pil.beats_sent, u_sb.chn_seen, u_sb.stat_seen, checks, resets,
        u_sink.stall_cycles);
    u_dut.u_ce_top_chk.report_coverage(case_name);
    errors += u_sb.errors + u_dut.u_ce_top_chk.failures + u_dut.u_ce_stream_chk.failures;
    if (errors == 0) $display("[tb] case %s: PASSED", case_name);
    else $display("[tb] case %s: FAILED, %0d errors", case_name, errors);
    $finish;
  end

endmodule
