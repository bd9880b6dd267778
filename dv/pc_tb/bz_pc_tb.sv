// Top-level testbench of the precoder
`timescale 1ns / 1ps

module bz_pc_tb;

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegDescSize = 12'h010;
  localparam logic [11:0] RegDescAlpha = 12'h014;
  localparam logic [11:0] RegDescPush = 12'h020;
  localparam logic [11:0] RegQueue = 12'h024;
  localparam logic [11:0] RegStatus = 12'h030;
  localparam logic [11:0] RegStatusBeta = 12'h034;
  localparam logic [11:0] RegStatusPop = 12'h038;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegErrDesc = 12'h050;
  localparam logic [11:0] RegStatusOvf = 12'h060;
  localparam logic [11:0] RegBlocksDone = 12'h06C;
  localparam logic [11:0] RegLimitCommit = 12'h070;
  localparam logic [11:0] RegLimitState = 12'h074;
  localparam logic [11:0] RegLimit = 12'h100;
  localparam logic [11:0] RegLimitCur = 12'h200;
  localparam logic [31:0] IdValue = 32'h5043_0100;
  localparam logic [11:0] Unlisted[4] = '{12'h004, 12'h078, 12'h0fc, 12'h3fc};

  localparam int QueueDepth = 4;
  localparam int NumTags = 16;
  localparam int QueuePollGap = 16;
  localparam int DrainSettle = 300;
  localparam int BetaSetupLead = 2;
  localparam realtime ClockPeriod = 2.083;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // The sources go idle only once the precoder is in reset, so beats are
  // still offered in the cycles between the fall of rst_n and edge A.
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
  logic         s_chn_tvalid;
  logic         s_chn_tready;
  logic [255:0] s_chn_tdata;
  logic [  3:0] s_chn_tuser;
  logic         s_chn_tlast;
  logic         s_sym_tvalid;
  logic         s_sym_tready;
  logic [255:0] s_sym_tdata;
  logic [  7:0] s_sym_tuser;
  logic         s_sym_tlast;
  logic         m_ant_tvalid;
  logic         m_ant_tready;
  logic [255:0] m_ant_tdata;
  logic [  8:0] m_ant_tuser;
  logic         m_ant_tlast;

  bz_pc_top u_dut (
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
      .s_chn_tvalid(s_chn_tvalid),
      .s_chn_tready(s_chn_tready),
      .s_chn_tdata (s_chn_tdata),
      .s_chn_tuser (s_chn_tuser),
      .s_chn_tlast (s_chn_tlast),
      .s_sym_tvalid(s_sym_tvalid),
      .s_sym_tready(s_sym_tready),
      .s_sym_tdata (s_sym_tdata),
      .s_sym_tuser (s_sym_tuser),
      .s_sym_tlast (s_sym_tlast),
      .m_ant_tvalid(m_ant_tvalid),
      .m_ant_tready(m_ant_tready),
      .m_ant_tdata (m_ant_tdata),
      .m_ant_tuser (m_ant_tuser),
      .m_ant_tlast (m_ant_tlast)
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

  bz_pc_tb_src #(
      .Name     ("chn"),
      .UserWidth(4)
  ) u_chn (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_chn_tvalid),
      .tready(s_chn_tready),
      .tdata (s_chn_tdata),
      .tuser (s_chn_tuser),
      .tlast (s_chn_tlast)
  );

  bz_pc_tb_src #(
      .Name     ("sym"),
      .UserWidth(8)
  ) u_sym (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_sym_tvalid),
      .tready(s_sym_tready),
      .tdata (s_sym_tdata),
      .tuser (s_sym_tuser),
      .tlast (s_sym_tlast)
  );

  bz_pc_tb_ant_sink u_sink (
      .clk   (clk),
      .tvalid(m_ant_tvalid),
      .tready(m_ant_tready)
  );

  bz_pc_tb_sb u_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_ant_tvalid),
      .tready(m_ant_tready),
      .tdata (m_ant_tdata),
      .tuser (m_ant_tuser),
      .tlast (m_ant_tlast)
  );

  // Ports quiet from edge A to edge R and changing only at rising edges
  bz_tb_reset_mon #(
      .Width(4),
      .Names("irq s_chn_tready s_sym_tready m_ant_tvalid")
  ) u_reset_mon (
      .clk       (clk),
      .rst_n     (rst_n),
      .pready    (pready),
      .handshakes({irq, s_chn_tready, s_sym_tready, m_ant_tvalid}),
      .pslverr   (pslverr)
  );

  // run settings
  string   case_dir;
  string   case_name;
  string   sink_mode;
  string   sym_mode;
  string   chn_mode;
  int      seed = 1;
  int      ready_pct = 70;
  int      burst_pct = 60;
  int      status_poll = 8;
  int      cycle_limit = 0;
  int      idle_limit = 200000;
  int      reset_start = -1;
  int      power_reset_edges = 0;
  int      max_beta_latency = 0;
  int      max_ant_latency = 0;
  int      max_sym_stall = -1;
  bit      check_gap = 0;

  // script
  string   script_line            [ $];
  int      script_number          [ $];
  int      pc = 0;
  int      prestarted_chn = -1;
  int      prestarted_sym = -1;

  // progress
  int      errors = 0;
  int      cycle = 0;
  int      idle_cycles = 0;
  int      accepted = 0;
  int      resets = 0;
  int      checks = 0;
  int      pushes = 0;
  int      packets_done = 0;
  int      status_read = 0;
  bit      blocks_done_known = 1;
  int      commits_pending = 0;
  int      commits_started = 0;
  int      beta_plan              [$];
  int      beta_record            [int];
  string   plan_path;
  string   record_path;
  process  commit_processes       [$];
  logic [7:0] irq_enable = 8'h00;
  bit      status_hold = 0;
  bit      reader_busy = 0;
  bit      apb_busy = 0;
  bit      case_done = 0;
  realtime release_time;

  // slot sizes by tag, from the accepted pushes
  int      tag_size               [NumTags];
  bit      tag_pending            [NumTags];

  // measurements, by slot tag or by symbol TUSER
  int      chn_beats = 0;
  int      chn_end                [NumTags];
  int      sym_end                [256];
  bit      sym_first = 1;
  bit      sym_waiting = 0;
  int      sym_offer = 0;
  bit      sym_after_reset = 1;
  int      sym_stall = 0;
  int      sym_first_wait = 0;
  int      beta_latency_max = -1;
  int      beta_latency_count = 0;
  int      ant_latency_max = -1;
  int      ant_latency_count = 0;
  int      slot_start             [NumTags];
  int      current_tag = -1;
  int      gap_checks = 0;
  int      gap_worst = 0;
  int      beta_start_offset = -1;
  int      beta_start_cycle       [NumTags];

  task automatic check(input bit condition, input string text);
    if (!condition) begin
      errors++;
      $error("[tb] case %s: %s", case_name, text);
    end
  endtask

  // The cycle count moves at the falling edge, so every block that samples
  // at the rising edge reads the same number.
  always @(negedge clk) cycle++;

  // idle watchdog, packets out
  always @(posedge clk) begin
    if ((s_chn_tvalid && s_chn_tready) || (s_sym_tvalid && s_sym_tready) ||
        (m_ant_tvalid && m_ant_tready))
      idle_cycles = 0;
    else idle_cycles++;
    if (rst_n && m_ant_tvalid && m_ant_tready && m_ant_tlast) packets_done++;
  end

  // Latencies and symbol backpressure. beta latency runs from the slot's
  // last channel beat to the first poll that sees its status entry, the
  // antenna latency from a block's last symbol beat to its last antenna
  // beat. The wait of the first block after a reset is not backpressure.
  always @(posedge clk) begin
    if (!rst_n) begin
      chn_beats = 0;
      sym_first = 1;
      sym_waiting = 0;
      sym_after_reset = 1;
      current_tag = -1;
      foreach (chn_end[t]) chn_end[t] = -1;
      foreach (tag_pending[t]) tag_pending[t] = 0;
      foreach (sym_end[u]) sym_end[u] = -1;
      foreach (slot_start[t]) slot_start[t] = -1;
    end else begin
      if (s_sym_tvalid && !s_sym_tready) begin
        if (!sym_first) sym_stall++;
        else if (!sym_after_reset) sym_first_wait++;
      end
      if (s_sym_tvalid && sym_first && !sym_waiting) begin
        sym_waiting = 1;
        sym_offer = cycle;
      end
      if (s_sym_tvalid && s_sym_tready) begin
        if (sym_first) begin
          slot_switch(s_sym_tuser[7:4], s_sym_tuser[3:0], sym_offer, cycle);
          sym_waiting = 0;
        end
        sym_first = s_sym_tlast;
        if (s_sym_tlast) begin
          sym_end[s_sym_tuser] = cycle;
          sym_after_reset = 0;
        end
      end
      if (s_chn_tvalid && s_chn_tready) begin
        chn_beats++;
        if (s_chn_tlast) begin
          if (tag_pending[s_chn_tuser] && chn_beats == 64 * tag_size[s_chn_tuser]) begin
            chn_end[s_chn_tuser] = cycle;
            tag_pending[s_chn_tuser] = 0;
          end
          chn_beats = 0;
        end
      end
      if (m_ant_tvalid && m_ant_tready && m_ant_tlast && !m_ant_tuser[8] &&
          sym_end[m_ant_tuser[7:0]] >= 0) begin
        ant_latency_count++;
        if (cycle - sym_end[m_ant_tuser[7:0]] > ant_latency_max)
          ant_latency_max = cycle - sym_end[m_ant_tuser[7:0]];
        sym_end[m_ant_tuser[7:0]] = -1;
      end
    end
  end

  // Slot switch on the symbol stream. The next slot's first block may wait
  // for at most 64 N_next + 1,500 cycles less the current slot's duration,
  // counted from the current slot's first symbol beat to the cycle the next
  // slot's block is offered.
  task automatic slot_switch(input int tag, input int block, input int offered,
                             input int taken);
    int duration;
    int bound;
    if (tag == current_tag) return;
    if (current_tag >= 0 && slot_start[current_tag] >= 0 && block == 0) begin
      duration = offered - slot_start[current_tag];
      bound = 64 * tag_size[tag] + 1500 - duration;
      if (bound < 0) bound = 0;
      gap_checks++;
      if (taken - offered - bound > gap_worst) gap_worst = taken - offered - bound;
      $display("[meas] case %s: slot %0d (N %0d) after slot %0d (N %0d): waited %0d cycles, bound %0d",
               case_name, tag, tag_size[tag], current_tag, tag_size[current_tag], taken - offered,
               bound);
      if (check_gap)
        check(taken - offered <= bound, $sformatf(
              "slot %0d waited %0d cycles after slot %0d, bound %0d", tag, taken - offered,
              current_tag, bound));
    end
    current_tag = tag;
    slot_start[tag] = taken;
  endtask

  // Start of each beta step, the first cycle of the DUT's own busy flag,
  // when the run names it
  `ifdef PC_TB_BETA_BUSY
  bit beta_busy_q = 0;
  int oldest;

  always @(posedge clk) begin
    if (rst_n && (`PC_TB_BETA_BUSY) && !beta_busy_q) begin
      oldest = -1;
      for (int t = 0; t < NumTags; t++)
        if (chn_end[t] >= 0 && beta_start_cycle[t] < chn_end[t] &&
            (oldest < 0 || chn_end[t] < chn_end[oldest]))
          oldest = t;
      if (oldest >= 0) begin
        beta_start_cycle[oldest] = cycle;
        beta_start_offset = cycle - chn_end[oldest];
      end
    end
    beta_busy_q = rst_n && (`PC_TB_BETA_BUSY);
  end
  `endif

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

  function automatic bit listed(input logic [11:0] addr);
    case (addr)
      RegId, RegDescSize, RegDescAlpha, RegDescPush, RegQueue, RegStatus, RegStatusBeta,
          RegStatusPop, RegIrqStatus, RegIrqEnable, RegLimitCommit, RegLimitState:
      return 1;
      default:
      return addr[1:0] == 0 && ((addr >= RegErrDesc && addr <= RegBlocksDone) ||
                                (addr >= RegLimit && addr < RegLimitCur + 12'h100));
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
    reg_read(RegQueue, value);
    level = int'(value[2:0]);
    check(level <= QueueDepth, $sformatf("QUEUE level %0d", level));
    check(value[16] == (level == QueueDepth), $sformatf(
          "QUEUE full bit %0d with level %0d", value[16], level));
    check(int'(value[7:4]) == accepted % NumTags, $sformatf(
          "QUEUE next tag %0d after %0d accepted pushes", value[7:4], accepted));
  endtask

  // Status reader: pops the head whenever STATUS shows valid, unless held
  task automatic status_reader();
    bit valid;
    forever begin
      repeat (status_poll > 0 ? status_poll : 1) @(posedge clk);
      if (status_hold) continue;
      reader_busy = 1;
      pop_status(valid);
      reader_busy = 0;
    end
  endtask

  // script commands
  task automatic do_push(input logic [31:0] size, input logic [31:0] alpha, input bit expect_error);
    int level;
    logic [31:0] unused;
    bit err;
    reg_write(RegDescSize, size);
    reg_write(RegDescAlpha, alpha);

    // An accepted push waits for room, because the model cannot know when the
    // loader takes a descriptor.
    if (!expect_error) begin
      read_queue(level);
      while (level >= QueueDepth) begin
        repeat (QueuePollGap) @(posedge clk);
        read_queue(level);
      end
    end

    apb_access(1, RegDescPush, 32'h1, unused, err);
    check(err == expect_error, $sformatf(
          "push %08h %08h: PSLVERR %0d, expected %0d", size, alpha, err, expect_error));
    pushes++;
    if (!err) begin
      tag_size[accepted%NumTags] = 64 << size[1:0];
      tag_pending[accepted%NumTags] = 1;
      chn_end[accepted%NumTags] = -1;
      beta_start_cycle[accepted%NumTags] = -1;
      accepted++;
    end
  endtask

  // Until both sources are empty and the expected lines of the segment have
  // been seen, or the first BEATS beats and ENTRIES entries of it when the
  // script gives them. Entries are not waited for while the reader is held.
  task automatic do_drain(input int beats = -1, input int entries = -1);
    while (u_chn.busy() || u_sym.busy() || commits_pending > 0 ||
           !u_sb.complete(beats, status_hold ? 0 : entries))
      @(posedge clk);
  endtask

  // The interrupt line is registered: once the streams have settled it
  // shows, in the cycle after a read of IRQ_STATUS, the bits that read
  // returned, masked by IRQ_ENABLE.
  task automatic read_irq_status(output logic [31:0] value);
    bit err;
    bit settled;
    while (apb_busy) @(posedge clk);
    apb_busy = 1;
    settled = !u_chn.busy() && !u_sym.busy() && u_sb.complete();
    u_apb.read(RegIrqStatus, value, err);
    @(posedge clk);
    if (settled)
      check(irq === |(value[7:0] & irq_enable), $sformatf(
            "irq %b after IRQ_STATUS read %02h with IRQ_ENABLE %02h", irq, value[7:0], irq_enable));
    apb_busy = 0;
    check(!err, "IRQ_STATUS read refused");
  endtask

  task automatic do_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] value;
    if (addr == RegIrqStatus) read_irq_status(value);
    else reg_read(addr, value, !listed(addr));
    check(value == expected, $sformatf(
          "check 0x%03h reads %08h, expected %08h", addr, value, expected));
    checks++;
  endtask

  task automatic do_write(input logic [11:0] addr, input logic [31:0] data, input bit expect_error);
    logic [31:0] unused;
    bit err;
    apb_access(1, addr, data, unused, err);
    if (addr == RegBlocksDone) blocks_done_known = 0;
    if (addr == RegIrqEnable) irq_enable = data[7:0];
    check(err == expect_error, $sformatf(
          "write 0x%03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_error));
    if (addr == RegDescPush && !err) accepted++;
  endtask

  task automatic set_status_hold(input bit value);
    status_hold = value;
    while (reader_busy) @(posedge clk);
  endtask

  task automatic wait_blocks(input int count);
    while (packets_done < count) @(posedge clk);
  endtask

  // Entries pushed since the reset: those popped, those in the FIFO and those
  // dropped on a full FIFO
  task automatic wait_status(input int count);
    logic [31:0] level;
    logic [31:0] dropped;
    bit err;
    forever begin
      while (apb_busy) @(posedge clk);
      apb_busy = 1;
      u_apb.read(RegStatus, level, err);
      u_apb.read(RegStatusOvf, dropped, err);
      apb_busy = 0;
      if (status_read + int'(level[18:16]) + int'(dropped[15:0]) >= count) break;
      repeat (QueuePollGap) @(posedge clk);
    end
  endtask

  // One entry read, checked and popped
  task automatic pop_status(output bit valid);
    logic [31:0] value;
    logic [31:0] beta;
    int tag;
    reg_read(RegStatus, value);
    valid = value[31];
    if (!valid) begin
      check(value == 32'h0, $sformatf("STATUS reads %08h while empty", value));
      return;
    end
    tag = int'(value[11:8]);
    if (!value[12] && chn_end[tag] >= 0) begin
      beta_latency_count++;
      if (cycle - chn_end[tag] > beta_latency_max) beta_latency_max = cycle - chn_end[tag];
    end
    reg_read(RegStatusBeta, beta);
    u_sb.status_entry(value, beta);
    reg_write(RegStatusPop, 32'h1);
    status_read++;
  endtask

  // The commit lands OFFSET cycles after the first cycle of the beta step of
  // TAG (0: in that cycle, -1: the cycle before). The step's start cannot be
  // told ahead from the ports, and its distance from the slot's last channel
  // beat varies with the loader's traffic, so the start comes from the plan
  // of an earlier run of the same case (+beta_plan), which the DUT's busy
  // flag recorded (+beta_record). Without a plan the distance the slot before
  // showed is used, and without the busy flag the commit is placed 100 cycles
  // before the status entry of the slot before showed. LIMIT_STATE is read at
  // once and must show the commit held exactly when it landed in the step.
  task automatic commit_sync(input int tag, input int offset, input int index);
    int target;
    int lead;
    logic [31:0] value;
    bit err;
    while (chn_end[tag] < 0) @(posedge clk);
    `ifdef PC_TB_BETA_BUSY
    lead = beta_start_offset;
    `else
    lead = beta_latency_max - 100;
    `endif
    if (index < beta_plan.size() && beta_plan[index] >= 0) begin
      target = beta_plan[index] + offset;
    end else begin
      check(lead > BetaSetupLead, $sformatf(
            "commit at the beta step of tag %0d: no earlier slot gave the step's start", tag));
      target = chn_end[tag] + lead + offset;
    end
    while (cycle < target - BetaSetupLead - 16) @(posedge clk);
    while (apb_busy) @(posedge clk);
    apb_busy = 1;
    while (cycle < target - BetaSetupLead) @(posedge clk);
    u_apb.write(RegLimitCommit, 32'h1, err);
    u_apb.read(RegLimitState, value, err);
    apb_busy = 0;
    $display("[tb] case %s: commit for the beta step of tag %0d aimed at cycle %0d%s%s", case_name,
             tag, target, index < beta_plan.size() && beta_plan[index] >= 0 ? " by the plan" : "",
             value[0] ? ", held by the running step" : ", not held");
    `ifdef PC_TB_BETA_BUSY
    while (beta_start_cycle[tag] < chn_end[tag]) @(posedge clk);
    beta_record[index] = beta_start_cycle[tag];
    if (record_path != "") save_record(record_path);
    $display("[tb] case %s: beta step of tag %0d started at cycle %0d, the commit landed %0d cycles after",
             case_name, tag, beta_start_cycle[tag], target - beta_start_cycle[tag]);
    check(target - beta_start_cycle[tag] == offset, $sformatf(
          "commit for tag %0d landed %0d cycles from the step's start, aimed at %0d", tag,
          target - beta_start_cycle[tag], offset));
    `endif
    check(value[0] == (offset >= 0), $sformatf(
          "commit %0d cycles from the beta step of tag %0d: LIMIT_STATE %08h", offset, tag, value));
  endtask

  // A commit_sync line comes before the slot's channel, so the commit waits
  // in a process of its own while the script goes on.
  task automatic start_commit(input int tag, input int offset);
    int index;
    index = commits_started++;
    commits_pending++;
    fork
      begin
        commit_processes.push_back(process::self());
        commit_sync(tag, offset, index);
        commits_pending--;
      end
    join_none
    #0;
  endtask

  // Plan and record: one line per commit_sync in script order, the cycle its
  // beta step started. The record is written as each start is seen, because
  // a simulator may stop at the first failed check.
  task automatic load_plan(input string path);
    int fd;
    int start;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%d\n", start) == 1) beta_plan.push_back(start);
    $fclose(fd);
  endtask

  task automatic save_record(input string path);
    int fd;
    if (commits_started == 0) return;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "[tb] cannot write %s", path);
    for (int i = 0; i < commits_started; i++)
      $fdisplay(fd, "%0d", beta_record.exists(i) ? beta_record[i] : -1);
    $fclose(fd);
  endtask

  task automatic stop_commits();
    while (commit_processes.size() > 0) begin
      process p;
      p = commit_processes.pop_front();
      if (p.status() != process::FINISHED) p.kill();
    end
    commits_pending = 0;
  endtask

  task automatic parse_packet(input int index, output logic [7:0] user, output int count,
                              output int cycles);
    string words[$];
    split_line(script_line[index], words);
    if (words.size() != 4 || (words[0] != "chn" && words[0] != "sym"))
      $fatal(1, "[tb] script line %0d: %s", script_number[index], script_line[index]);
    user   = 8'(words[1].atohex());
    count  = words[2].atoi();
    cycles = words[3].atoi();
  endtask

  task automatic need_words(input int count, input int have);
    if (have != count) $fatal(1, "[tb] script line %0d: %s", script_number[pc], script_line[pc]);
  endtask

  // Runs the script up to its end or up to the next reset, which is left for
  // the caller.
  task automatic run_script(output bit reset_pending);
    string words[$];
    logic [7:0] user;
    int count;
    int cycles;
    bit valid;
    int offset;
    reset_pending = 0;
    while (pc < script_line.size()) begin
      split_line(script_line[pc], words);
      case (words[0])
        "push": begin
          need_words(4, words.size());
          do_push(words[1].atohex(), words[2].atohex(), words[3].atoi() != 0);
        end
        "chn": begin
          parse_packet(pc, user, count, cycles);
          if (prestarted_chn != pc) u_chn.start(4'(user), count, cycles);
        end
        "sym": begin
          parse_packet(pc, user, count, cycles);
          if (prestarted_sym != pc) u_sym.start(user, count, cycles);
        end
        "wait": begin
          if (words.size() < 2)
            $fatal(1, "[tb] script line %0d: %s", script_number[pc], script_line[pc]);
          case (words[1])
            "chn": u_chn.wait_done();
            "sym": u_sym.wait_done();
            "status": wait_status(words[2].atoi());
            "blocks": wait_blocks(words[2].atoi());
            default:
            $fatal(1, "[tb] script line %0d: %s", script_number[pc], script_line[pc]);
          endcase
        end
        "commit_sync": begin
          offset = 0;
          if (words.size() > 2 && $sscanf(words[2], "%d", offset) != 1)
            $fatal(1, "[tb] script line %0d: %s", script_number[pc], script_line[pc]);
          start_commit(words[1].atohex(), offset);
        end
        "pop": begin
          pop_status(valid);
          check(valid, "pop with the status FIFO empty");
        end
        "gap": repeat (words[1].atoi()) @(posedge clk);
        "sink_hold": u_sink.set_hold(words[1].atoi() != 0);
        "status_hold": set_status_hold(words[1].atoi() != 0);
        "drain": begin
          if (words.size() == 3) do_drain(words[1].atoi(), words[2].atoi());
          else do_drain();
        end
        "check": begin
          need_words(3, words.size());
          do_check(12'(words[1].atohex()), words[2].atohex());
        end
        "write": begin
          need_words(4, words.size());
          do_write(12'(words[1].atohex()), words[2].atohex(), words[3].atoi() != 0);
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
  // precoder runs on up to edge A, the second edge that samples rst_n low,
  // and drops its ready, valid and interrupt outputs just after it.
  task automatic assert_reset();
    int waited;

    // Fall in a cycle in which a channel or symbol beat moves and an antenna
    // beat is offered, where the script gets there within the wait.
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(((s_chn_tvalid && s_chn_tready) || (s_sym_tvalid && s_sym_tready)) && m_ant_tvalid)
               && waited < 20000);
    check(((s_chn_tvalid && s_chn_tready) || (s_sym_tvalid && s_sym_tready)) && m_ant_tvalid,
          "no cycle with beats flowing in and out before the reset");
    case ($unsigned(
        seed + resets
    ) % 3)
      0: #0.4 rst_n = 1'b0;
      1: #0.9 rst_n = 1'b0;
      default: #1.6 rst_n = 1'b0;
    endcase
    $display("[tb] case %s: reset at cycle %0d, %0d antenna beats and %0d status entries seen",
             case_name, cycle, u_sb.ant_seen, u_sb.stat_seen);
    repeat (2) @(posedge clk);
    #0.1;
    source_rst_n = 1'b0;
    check(!pready && !s_chn_tready && !s_sym_tready && !m_ant_tvalid && !irq, $sformatf(
          "just after edge A: pready %0d s_chn_tready %0d s_sym_tready %0d m_ant_tvalid %0d irq %0d",
          pready,
          s_chn_tready,
          s_sym_tready,
          m_ant_tvalid,
          irq
          ));
    u_sb.reset_marker();
    accepted = 0;
    packets_done = 0;
    status_read = 0;
    blocks_done_known = 1;
    irq_enable = 8'h00;
    resets++;
    repeat (3 + $unsigned(seed) % 4) @(posedge clk);

    // release just after an edge, so a whole cycle follows before E1
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    source_rst_n = 1'b1;
    release_time = $realtime - 0.3;
  endtask

  function automatic int next_line(input string command);
    for (int i = pc; i < script_line.size(); i++)
      if (script_line[i].substr(0, command.len()) == {command, " "}) return i;
    return -1;
  endfunction

  // In the first cycle after the internal reset releases, or a cycle or two
  // later as the seed picks, the next channel and symbol packets are offered
  // and ID is read. R is edge 3 counted from the release. The read's access
  // phase is extended through R and completes at the edge after R, or has no
  // wait state once R has passed.
  task automatic probe_release();
    logic [7:0] user;
    int count;
    int cycles;
    int start_edge;
    int done_edge;
    logic [31:0] value;
    bit err;

    start_edge = reset_start >= 0 ? reset_start : $unsigned(seed) % 3;
    repeat (start_edge) @(posedge clk);
    if (start_edge > 0) #0.3;

    prestarted_chn = next_line("chn");
    if (prestarted_chn >= 0) begin
      parse_packet(prestarted_chn, user, count, cycles);
      u_chn.start(4'(user), count, cycles);
    end
    prestarted_sym = next_line("sym");
    if (prestarted_sym >= 0) begin
      parse_packet(prestarted_sym, user, count, cycles);
      u_sym.start(user, count, cycles);
    end

    apb_access(0, RegId, 32'h0, value, err);
    done_edge = int'(($realtime - release_time) / ClockPeriod);
    check(!err && value == IdValue, $sformatf(
          "ID read out of reset: %08h, PSLVERR %0d", value, err));
    check(done_edge == (start_edge + 2 > 4 ? start_edge + 2 : 4), $sformatf(
          "ID read started %0d edges after the release completed at edge %0d", start_edge, done_edge
          ));
    $display(
        "[tb] case %s: access started %0d edges after the release completed at edge %0d%s%s",
        case_name, start_edge, done_edge, prestarted_chn >= 0 ? ", channel beat offered" : "",
        prestarted_sym >= 0 ? ", symbol beat offered" : "");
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
      stop_commits();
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

  bind bz_pc_top bz_pc_top_chk u_pc_top_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .s_chn_tvalid(s_chn_tvalid),
      .s_chn_tready(s_chn_tready),
      .s_chn_tdata (s_chn_tdata),
      .s_chn_tuser (s_chn_tuser),
      .s_chn_tlast (s_chn_tlast),
      .s_sym_tvalid(s_sym_tvalid),
      .s_sym_tready(s_sym_tready),
      .s_sym_tdata (s_sym_tdata),
      .s_sym_tuser (s_sym_tuser),
      .s_sym_tlast (s_sym_tlast),
      .m_ant_tvalid(m_ant_tvalid),
      .m_ant_tready(m_ant_tready),
      .m_ant_tdata (m_ant_tdata),
      .m_ant_tuser (m_ant_tuser),
      .m_ant_tlast (m_ant_tlast)
  );

  initial begin
    logic [31:0] value;

    foreach (tag_size[t]) tag_size[t] = 0;
    foreach (beta_start_cycle[t]) beta_start_cycle[t] = -1;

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
    if (!$value$plusargs("sym=%s", sym_mode)) sym_mode = "paced";
    if (!$value$plusargs("chn=%s", chn_mode)) chn_mode = "paced";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("burst_pct=%d", burst_pct));
    void'($value$plusargs("status_poll=%d", status_poll));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    void'($value$plusargs("idle_limit=%d", idle_limit));
    void'($value$plusargs("reset_start=%d", reset_start));
    void'($value$plusargs("max_beta_latency=%d", max_beta_latency));
    void'($value$plusargs("max_ant_latency=%d", max_ant_latency));
    void'($value$plusargs("max_sym_stall=%d", max_sym_stall));
    check_gap = $test$plusargs("check_gap");
    if ($value$plusargs("beta_plan=%s", plan_path)) load_plan(plan_path);
    if (!$value$plusargs("beta_record=%s", record_path)) record_path = "";
    if (sink_mode == "ready") ready_pct = 100;

    load_script({case_dir, "/script.txt"});
    u_reset_mon.block_name = "bz_pc_top";
    u_dut.u_pc_stream_chk.case_name = case_name;
    foreach (script_line[i]) if (reset_line(i)) u_reset_mon.armed = 1;
    u_chn.load({case_dir, "/chn.txt"});
    u_sym.load({case_dir, "/sym.txt"});
    u_chn.configure(chn_mode, burst_pct, seed * 5 + 1);
    u_sym.configure(sym_mode, burst_pct, seed * 3 + 2);
    u_sb.case_name = case_name;
    u_sb.load_antennas({case_dir, "/ant.txt"});
    u_sb.load_status({case_dir, "/status.txt"});
    u_sb.load_power({case_dir, "/power.txt"});
    u_sink.configure(sink_mode, ready_pct, seed * 7 + 3);
    $display(
        "[tb] case %s: %0d script lines, %0d channel beats, %0d symbol beats, %0d antenna beats, %0d status entries, seed %0d, sink %s, symbols %s, channel %s",
        case_name, script_line.size(), u_chn.beat_data.size(), u_sym.beat_data.size(),
        u_sb.ant_expected_total(), u_sb.stat_expected_total(), seed, sink_mode, sym_mode, chn_mode);
    if (cycle_limit <= 0) check(0, "no cycle limit in meta.json");
    check(u_sb.ant_expected_total() > 0, "the case expects no antenna beat, so it checks nothing");
    check(u_sb.power_known || u_sb.loaded_expected() == 0,
          "no power figures from the model, so the beta bound cannot be checked");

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

    // Unlisted addresses answer PSLVERR with PRDATA 0
    foreach (Unlisted[i]) begin
      reg_read(Unlisted[i], value, 1);
      check(value == 32'h0, $sformatf("unlisted 0x%03h reads %08h", Unlisted[i], value));
    end

    fork : main_run
      run_all();
      watchdog();
    join_any
    disable main_run;

    if (case_done) begin
      // STATUS empty once every entry has been popped
      reg_read(RegStatus, value);
      check(value == 32'h0, $sformatf("STATUS reads %08h after the drain", value));
      reg_read(RegStatusBeta, value);
      check(value == 32'h0, $sformatf("STATUS_BETA reads %08h after the drain", value));
      read_irq_status(value);
      check(value[0] == 1'b0, $sformatf("IRQ_STATUS reads %02h with the status FIFO empty", value));
      reg_read(RegLimitState, value);
      check(value == 32'h0, $sformatf("LIMIT_STATE reads %08h after the drain", value));

      // BLOCKS_DONE against the packets seen since the reset, unless the script cleared it
      if (blocks_done_known) begin
        reg_read(RegBlocksDone, value);
        check(value == (packets_done > 65535 ? 65535 : packets_done), $sformatf(
              "BLOCKS_DONE reads %0d, %0d antenna packets ended since the reset", value,
              packets_done));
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
        "[meas] case %s: beta latency %0d cycles at most over %0d slots (status polled every %0d cycles), last antenna beat %0d cycles after the last symbol beat at most over %0d blocks, symbol backpressure %0d cycles inside blocks and %0d on first beats, %0d slot switches with the worst %0d cycles over the bound",
        case_name, beta_latency_max, beta_latency_count, status_poll, ant_latency_max,
        ant_latency_count, sym_stall, sym_first_wait, gap_checks, gap_worst);
    if (max_beta_latency > 0)
      check(beta_latency_count > 0 && beta_latency_max <= max_beta_latency, $sformatf(
            "beta latency %0d cycles over %0d slots, target %0d",
            beta_latency_max,
            beta_latency_count,
            max_beta_latency
            ));
    if (max_ant_latency > 0)
      check(ant_latency_count > 0 && ant_latency_max <= max_ant_latency, $sformatf(
            "antenna latency %0d cycles over %0d blocks, target %0d",
            ant_latency_max,
            ant_latency_count,
            max_ant_latency
            ));
    if (max_sym_stall >= 0)
      check(sym_stall + sym_first_wait <= max_sym_stall, $sformatf(
            "symbol backpressure %0d cycles (%0d on first beats), target %0d",
            sym_stall + sym_first_wait, sym_first_wait, max_sym_stall
            ));
    if (check_gap) check(gap_checks > 0, "no slot switch seen");

    $display(
        "[tb] case %s: %0d cycles, %0d pushes, %0d channel beats, %0d symbol beats, %0d antenna beats, %0d status entries, %0d bound checks, %0d checks, %0d resets, %0d sink stall cycles",
        case_name, cycle, pushes, u_chn.beats_sent, u_sym.beats_sent, u_sb.ant_seen, u_sb.stat_seen,
        u_sb.bound_checks, checks, resets, u_sink.stall_cycles);
    u_dut.u_pc_top_chk.report_coverage(case_name);
    errors += u_sb.errors + u_dut.u_pc_top_chk.failures + u_dut.u_pc_stream_chk.failures;
    if (errors == 0) $display("[tb] case %s: PASSED", case_name);
    else $display("[tb] case %s: FAILED, %0d errors", case_name, errors);
    $finish;
  end

endmodule
