// Top-level testbench of the central build
`timescale 1ns / 1ps

module bz_tb;

  `include "bz_regs.vh"

  localparam int QueueDepth = 4;
  localparam int PollGap = 16;
  // Release 1.0 as the interface specification states it
  localparam logic [31:0] IdRelease = 32'h425A_0100;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // The sources go idle only once the block is in reset, so beats are still
  // offered in the cycles between the fall of rst_n and edge A.
  logic source_rst_n = 1'b1;

  // 480 MHz, period 2.083 ns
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
  logic         s_ant_tvalid;
  logic         s_ant_tready;
  logic [255:0] s_ant_tdata;
  logic [  7:0] s_ant_tuser;
  logic         s_ant_tlast;
  logic         s_chn_tvalid;
  logic         s_chn_tready;
  logic [255:0] s_chn_tdata;
  logic [  3:0] s_chn_tuser;
  logic         s_chn_tlast;
  logic         m_llr_tvalid;
  logic         m_llr_tready;
  logic [ 63:0] m_llr_tdata;
  logic [  2:0] m_llr_tid;
  logic [  8:0] m_llr_tuser;
  logic         m_llr_tlast;

  bz_central_top u_dut (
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
      .s_ant_tvalid(s_ant_tvalid),
      .s_ant_tready(s_ant_tready),
      .s_ant_tdata (s_ant_tdata),
      .s_ant_tuser (s_ant_tuser),
      .s_ant_tlast (s_ant_tlast),
      .s_chn_tvalid(s_chn_tvalid),
      .s_chn_tready(s_chn_tready),
      .s_chn_tdata (s_chn_tdata),
      .s_chn_tuser (s_chn_tuser),
      .s_chn_tlast (s_chn_tlast),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tdata (m_llr_tdata),
      .m_llr_tid   (m_llr_tid),
      .m_llr_tuser (m_llr_tuser),
      .m_llr_tlast (m_llr_tlast)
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

  bz_tb_axis_src #(
      .DATA_W(256),
      .USER_W(8),
      .NAME  ("ant")
  ) u_ant (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_ant_tvalid),
      .tready(s_ant_tready),
      .tdata (s_ant_tdata),
      .tuser (s_ant_tuser),
      .tlast (s_ant_tlast)
  );

  bz_tb_axis_src #(
      .DATA_W(256),
      .USER_W(4),
      .NAME  ("chn")
  ) u_chn (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_chn_tvalid),
      .tready(s_chn_tready),
      .tdata (s_chn_tdata),
      .tuser (s_chn_tuser),
      .tlast (s_chn_tlast)
  );

  bz_tb_llr_sink u_sink (
      .clk   (clk),
      .tvalid(m_llr_tvalid),
      .tready(m_llr_tready),
      .tlast (m_llr_tlast)
  );

  bz_tb_llr_sb u_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_llr_tvalid),
      .tready(m_llr_tready),
      .tdata (m_llr_tdata),
      .tid   (m_llr_tid),
      .tuser (m_llr_tuser),
      .tlast (m_llr_tlast)
  );

  bz_tb_monitor u_mon (
      .clk       (clk),
      .rst_n     (rst_n),
      .ant_tvalid(s_ant_tvalid),
      .ant_tready(s_ant_tready),
      .ant_tuser (s_ant_tuser),
      .ant_tlast (s_ant_tlast),
      .chn_tvalid(s_chn_tvalid),
      .chn_tready(s_chn_tready),
      .llr_tvalid(m_llr_tvalid),
      .llr_tready(m_llr_tready),
      .llr_tuser (m_llr_tuser)
  );

  bz_tb_reset_mon #(
      .Width(4),
      .Names("irq s_ant_tready s_chn_tready m_llr_tvalid")
  ) u_reset_mon (
      .clk       (clk),
      .rst_n     (rst_n),
      .pready    (pready),
      .handshakes({irq, s_ant_tready, s_chn_tready, m_llr_tvalid}),
      .pslverr   (pslverr)
  );

  typedef int int_queue[$];

  // run settings
  string        case_dir;
  string        case_name;
  string        sink_mode;
  int           seed = 1;
  int           ant_gap_pct = 10;
  int           chn_gap_pct = 5;
  int           ant_period = 0;
  int           ready_pct = 70;
  int           freeze_len = 3000;
  int           freeze_every = 500;
  int           watchdog = 100000;
  int           drain_settle = 200;
  bit           reset_test = 0;
  int           reset_wait = 200000;
  bit           ant_spread = 0;
  int           max_latency = 0;
  int           max_ant_stall = -1;
  int           cycle_limit = 0;
  int           power_reset_edges = 0;

  // case files
  logic  [31:0] desc_size           [ $];
  logic  [31:0] desc_iter           [ $];
  logic  [31:0] desc_mod            [ $];
  logic  [31:0] desc_noise          [ $];
  bit           desc_reject         [ $];
  int           slot_gap            [ $];
  string        counter_name        [ $];
  int           counter_value       [ $];
  int           status_lines = 0;
  logic  [31:0] status_last         [18];

  // progress
  int           errors = 0;
  int           accepted = 0;
  int           queue_level = 0;
  bit           case_done = 0;
  bit           probe_done = 0;
  int           reset_low_edges = 0;

  // Every check has a name, so a known failure can be matched to the one
  // check it is listed for.
  int           failed_checks       [string];
  string        failed_list;

  task automatic check(input string name, input bit condition, input string text);
    if (!condition) begin
      errors++;
      failed_checks[name]++;
      $error("[tb] case %s: %s check: %s", case_name, name, text);
    end
  endtask

  // case file loading
  import bz_tb_text_pkg::split_line;

  task automatic load_descriptors(input string path);
    int fd;
    string line;
    string words[$];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[tb] cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() < 4 || words.size() > 5 || (words.size() == 5 && words[4] != "E"))
        $fatal(1, "[tb] malformed descriptor line %0d in %s", desc_size.size() + 1, path);
      desc_size.push_back(words[0].atohex());
      desc_iter.push_back(words[1].atohex());
      desc_mod.push_back(words[2].atohex());
      desc_noise.push_back(words[3].atohex());
      desc_reject.push_back(words.size() == 5);
    end
    $fclose(fd);
  endtask

  task automatic load_status(input string path);
    int fd;
    string line;
    string words[$];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[tb] cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 18)
        $fatal(1, "[tb] malformed status line %0d in %s", status_lines + 1, path);
      foreach (words[i]) status_last[i] = words[i].atohex();
      status_lines++;
    end
    $fclose(fd);
  endtask

  task automatic load_counters(input string path);
    int fd;
    string line;
    string words[$];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[tb] cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2) $fatal(1, "[tb] malformed counter line in %s: %s", path, line);
      counter_name.push_back(words[0]);
      counter_value.push_back(words[1].atoi());
    end
    $fclose(fd);
  endtask

  // Idle antenna cycles before each slot, one line per slot. Cases written
  // before the file existed have none.
  task automatic load_gaps(input string path);
    int fd;
    int count;
    int value;
    slot_gap.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d\n", value);
      if (count == 1) slot_gap.push_back(value);
      else if (count == 0) $fatal(1, "[tb] malformed line %0d in %s", slot_gap.size() + 1, path);
      else break;
    end
    $fclose(fd);
  endtask

  // Register names as doc/interface.rst gives them, indexed ones with the index.
  function automatic int register_address(input string name);
    string base;
    int index;
    if (name.len() > 1 && name[name.len()-1] >= "0" && name[name.len()-1] <= "9") begin
      base  = name.substr(0, name.len() - 2);
      index = name[name.len()-1] - "0";
    end else begin
      base  = name;
      index = -1;
    end
    if (index < 0) begin
      case (base)
        "ERR_DESC":     return BZ_R_ERR_DESC;
        "ERR_ANT":      return BZ_R_ERR_ANT;
        "ERR_CHAN":     return BZ_R_ERR_CHAN;
        "SLOTS_DONE":   return BZ_R_SLOTS_DONE;
        "QUEUE":        return BZ_R_QUEUE;
        "IRQ_STATUS":   return BZ_R_IRQ_STATUS;
        "IRQ_ENABLE":   return BZ_R_IRQ_ENABLE;
        "LATE_TIMEOUT": return BZ_R_LATE_TIMEOUT;
        "STATUS_TAG":   return BZ_R_STATUS_TAG;
        default:        return -1;
      endcase
    end
    if (index > 7) return -1;
    case (base)
      "RU_LATE":  if (index < 4) return BZ_R_RU_LATE0 + 4 * index;
      "RU_FRAME": if (index < 4) return BZ_R_RU_FRAME0 + 4 * index;
      "LLR_SAT":  return BZ_R_LLR_SAT0 + 4 * index;
      "PIVOT":    return BZ_R_PIVOT0 + 4 * index;
      "GAMMA":    return BZ_R_GAMMA0 + 4 * index;
      "RHO":      return BZ_R_RHO0 + 4 * index;
      default:    ;
    endcase
    return -1;
  endfunction

  // register access
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 0);
    bit err;
    u_apb.write(addr, data, err);
    check("apb", err == expect_error, $sformatf(
          "write 0x%03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_error));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 0);
    bit err;
    u_apb.read(addr, data, err);
    check("apb", err == expect_error, $sformatf(
          "read 0x%03h: PSLVERR %0d, expected %0d", addr, err, expect_error));
  endtask

  task automatic read_queue();
    logic [31:0] value;
    reg_read(BZ_R_QUEUE, value);
    queue_level = value[2:0];
    check("queue", value[2:0] <= QueueDepth, $sformatf("QUEUE level %0d", value[2:0]));
    check("queue", value[16] == (value[2:0] == QueueDepth), $sformatf(
          "QUEUE full bit %0d with level %0d", value[16], value[2:0]));
    check("queue", value[7:4] == accepted % 16, $sformatf(
          "QUEUE next tag %0d after %0d accepted pushes", value[7:4], accepted));
    if (value[2:0] > 0)
      check("queue", value[11:8] == (accepted - value[2:0]) % 16, $sformatf(
            "QUEUE oldest tag %0d with level %0d after %0d accepted pushes",
            value[11:8],
            value[2:0],
            accepted
            ));
  endtask

  // Register basics, run once per reset.
  task automatic check_register_map();
    logic [31:0] value;
    reg_read(BZ_R_ID, value);
    check("registers", value == IdRelease, $sformatf("ID reads %08h", value));
    reg_write(BZ_R_ID, 32'hFFFF_FFFF);
    reg_read(BZ_R_ID, value);
    check("registers", value == IdRelease, $sformatf("ID reads %08h after a write", value));
    reg_read(BZ_R_BUILD, value);
    check("registers", value[0] == 1'b0, $sformatf("BUILD reads %08h in the central build", value));
    reg_read(12'h00C, value, 1);
    check("registers", value == 32'h0, $sformatf("unlisted address 0x00C reads %08h", value));
    reg_write(12'hFFC, 32'h1234_5678, 1);
    reg_read(BZ_R_LATE_TIMEOUT, value);
    check("registers", value[15:0] == 16'd4096, $sformatf(
          "LATE_TIMEOUT reset value %0d", value[15:0]));
    reg_write(BZ_R_IRQ_ENABLE, (1 << BZ_IRQ_W) - 1);
  endtask

  // descriptor pushes, staged fields first
  task automatic push_descriptors();
    bit err;
    for (int i = 0; i < desc_size.size(); i++) begin
      reg_write(BZ_R_DESC_NOISE, desc_noise[i]);
      reg_write(BZ_R_DESC_SIZE, desc_size[i]);
      reg_write(BZ_R_DESC_ITER, desc_iter[i]);
      reg_write(BZ_R_DESC_MOD, desc_mod[i]);
      if (!desc_reject[i]) begin
        read_queue();
        while (queue_level >= QueueDepth) begin
          repeat (PollGap) @(posedge clk);
          read_queue();
        end
      end
      u_apb.write(BZ_R_DESC_PUSH, 32'h1, err);
      check("descriptor", err == desc_reject[i], $sformatf(
            "descriptor %0d (%08h %08h %08h %08h): PSLVERR %0d, expected %0d",
            i,
            desc_size[i],
            desc_iter[i],
            desc_mod[i],
            desc_noise[i],
            err,
            desc_reject[i]
            ));
      if (!err) accepted++;
    end
  endtask

  task automatic wait_drain();
    forever begin
      read_queue();
      if (queue_level == 0 && u_sb.complete() && u_ant.done() && u_chn.done()) break;
      repeat (PollGap) @(posedge clk);
    end
  endtask

  task automatic check_counters();
    logic [31:0] value;
    int address;
    logic [8:0] irq_expected;
    logic [8:0] irq_known;
    int counters_listed;
    irq_expected = '0;
    irq_known = '0;
    counters_listed = 0;
    for (int i = 0; i < counter_name.size(); i++) begin
      address = register_address(counter_name[i]);
      if (address < 0) $fatal(1, "[tb] unknown register %s in counters.txt", counter_name[i]);
      reg_read(address[11:0], value);
      check("counters", value == counter_value[i], $sformatf(
            "%s reads %0d, expected %0d", counter_name[i], value, counter_value[i]));

      // The interrupt bit of each counter class is set once the class has counted.
      if (counter_name[i] == "SLOTS_DONE") begin
        irq_known[BZ_IRQ_SLOT_DONE] = 1;
        irq_expected[BZ_IRQ_SLOT_DONE] = counter_value[i] > 0;
      end
      if (counter_name[i] == "ERR_DESC") begin
        irq_known[BZ_IRQ_DESC_ERR] = 1;
        irq_expected[BZ_IRQ_DESC_ERR] = counter_value[i] > 0;
      end
      if (counter_name[i] == "ERR_ANT") begin
        irq_known[BZ_IRQ_ANT_ERR] = 1;
        irq_expected[BZ_IRQ_ANT_ERR] = counter_value[i] > 0;
      end
      if (counter_name[i] == "ERR_CHAN") begin
        irq_known[BZ_IRQ_CHAN_ERR] = 1;
        irq_expected[BZ_IRQ_CHAN_ERR] = counter_value[i] > 0;
      end
      if (counter_name[i].substr(0, 6) == "LLR_SAT") begin
        irq_known[BZ_IRQ_LLR_SAT] = 1;
        irq_expected[BZ_IRQ_LLR_SAT] |= counter_value[i] > 0;
      end
      if (counter_name[i].substr(0, 4) == "PIVOT") begin
        irq_known[BZ_IRQ_PIVOT] = 1;
        irq_expected[BZ_IRQ_PIVOT] |= counter_value[i] > 0;
      end
      if (counter_name[i] inside {"SLOTS_DONE", "ERR_DESC", "ERR_ANT", "ERR_CHAN"} ||
          counter_name[i].substr(
              0, 6
          ) == "LLR_SAT" || counter_name[i].substr(
              0, 4
          ) == "PIVOT")
        counters_listed++;
      if (counter_value[i] == 65535) begin
        irq_known[BZ_IRQ_CNT_SAT] = 1;
        irq_expected[BZ_IRQ_CNT_SAT] = 1;
      end
    end

    // With every counter of the central build listed, CNT_SAT is known either way.
    if (counters_listed == 20) irq_known[BZ_IRQ_CNT_SAT] = 1;

    reg_read(BZ_R_IRQ_STATUS, value);
    check("irq", (value[8:0] & irq_known) == (irq_expected & irq_known), $sformatf(
          "IRQ_STATUS reads %03h, expected %03h in bits %03h", value[8:0], irq_expected, irq_known
          ));
    check("irq", value[BZ_IRQ_RU_LATE] == 1'b0 && value[BZ_IRQ_RU_FRAME] == 1'b0, $sformatf(
          "IRQ_STATUS reads %03h, radio-unit bits set in the central build", value[8:0]));
    @(posedge clk);
    check("irq", irq == (value[8:0] != 0), $sformatf(
          "irq is %0d with IRQ_STATUS %03h and every source enabled", irq, value[8:0]));
  endtask

  // Clear one counter by a write, preferably one that has counted, and read
  // it back as zero while every other counter keeps its count.
  task automatic check_counter_clear();
    logic [31:0] value;
    int cleared;
    if (counter_name.size() == 0) return;
    cleared = 0;
    foreach (counter_value[i])
      if (counter_value[i] > 0) begin
        cleared = i;
        break;
      end
    reg_write(register_address(counter_name[cleared]), 32'h0);
    reg_read(register_address(counter_name[cleared]), value);
    check("counters", value == 0, $sformatf(
          "%s reads %0d after a clear", counter_name[cleared], value));

    foreach (counter_name[i]) begin
      if (i == cleared) continue;
      reg_read(register_address(counter_name[i]), value);
      check("counters", value == counter_value[i], $sformatf(
            "%s reads %0d after %s was cleared, expected %0d",
            counter_name[i],
            value,
            counter_name[cleared],
            counter_value[i]
            ));
    end
  endtask

  task automatic check_status();
    logic [31:0] tag_before;
    logic [31:0] tag_after;
    logic [31:0] value;
    logic [15:0] updates;
    updates = status_lines[15:0];
    reg_read(BZ_R_STATUS_TAG, tag_before);
    for (int u = 0; u < 8; u++) begin
      reg_read(BZ_R_GAMMA0 + 4 * u, value);
      check("status", value == (status_lines > 0 ? status_last[2+u] : 0), $sformatf(
            "GAMMA%0d reads %05h, expected %05h", u, value, status_lines > 0 ? status_last[2+u] : 0
            ));
      reg_read(BZ_R_RHO0 + 4 * u, value);
      check("status", value == (status_lines > 0 ? status_last[10+u] : 0), $sformatf(
            "RHO%0d reads %04h, expected %04h", u, value, status_lines > 0 ? status_last[10+u] : 0
            ));
    end
    reg_read(BZ_R_STATUS_TAG, tag_after);
    check("status", tag_before == tag_after, $sformatf(
          "STATUS_TAG changed from %08h to %08h after the drain", tag_before, tag_after));
    if (status_lines > 0)
      check("status", tag_after == {updates, 7'd0, 1'b1, status_last[0][3:0], status_last[1][3:0]},
            $sformatf(
            "STATUS_TAG reads %08h, expected tag %0d blk %0d valid, %0d updates",
            tag_after,
            status_last[0],
            status_last[1],
            status_lines
            ));
    else
      check("status", tag_after == 0, $sformatf(
            "STATUS_TAG reads %08h with no status update", tag_after));
  endtask

  // Symbol time of every antenna packet, (N + CP) samples at 30.72 Msps on the
  // 480 MHz clock, taken from the descriptor of the packet's slot tag.
  function automatic int_queue antenna_periods();
    int periods[$];
    int slot_size[$];
    int slot;
    int symbols;
    logic [3:0] tag;
    for (int i = 0; i < desc_size.size(); i++)
    if (!desc_reject[i]) slot_size.push_back(desc_size[i]);
    slot = 0;
    if (slot_size.size() == 0) return periods;
    for (int i = 0; i < u_ant.beat_data.size(); i++) begin
      if (i > 0 && !u_ant.beat_last[i-1]) continue;
      tag = u_ant.beat_user[i][7:4];
      while (slot < slot_size.size() - 1 && slot % 16 != tag) slot++;
      symbols = (64 << slot_size[slot][1:0]) + slot_size[slot][16:8];
      periods.push_back((symbols * 125) / 8);
    end
    return periods;
  endfunction

  // Idle cycles before the first antenna packet of every slot but the first
  function automatic int_queue antenna_leads();
    int leads[$];
    int slot;
    logic [3:0] tag;
    logic [3:0] last_tag;
    slot = 0;
    for (int i = 0; i < u_ant.beat_data.size(); i++) begin
      if (i > 0 && !u_ant.beat_last[i-1]) continue;
      tag = u_ant.beat_user[i][7:4];
      if (i > 0 && tag != last_tag) begin
        while (slot < slot_gap.size() - 1 && slot % 16 != tag) slot++;
        leads.push_back(slot < slot_gap.size() && slot % 16 == tag ? slot_gap[slot] : 0);
      end else begin
        leads.push_back(0);
      end
      last_tag = tag;
    end
    return leads;
  endfunction

  // The first access after a reset is the first descriptor's noise word, read
  // back at once, because a write lost to the reset synchronizer is the hazard.
  task automatic run_case();
    logic [31:0] value;
    if (desc_size.size() > 0) begin
      reg_write(BZ_R_DESC_NOISE, desc_noise[0]);
      reg_read(BZ_R_DESC_NOISE, value);
      check("descriptor", value[15:0] == desc_noise[0][15:0], $sformatf(
            "DESC_NOISE reads %04h after the first write of %04h", value[15:0], desc_noise[0][15:0]
            ));
    end
    check_register_map();
    push_descriptors();
    wait_drain();
    case_done = 1;
  endtask

  task automatic restart_models();
    accepted = 0;
    queue_level = 0;
    case_done = 0;
    u_ant.restart();
    u_chn.restart();
    u_sb.restart();
    u_mon.restart();
  endtask

  // Release rst_n just after an edge, so the setup phase and the first beats
  // fill the first cycle out of reset. A short power-up reset is released
  // just after the edge that samples rst_n low for the given count of edges.
  task automatic release_reset(input int edges = 0);
    if (edges > 0) wait (reset_low_edges >= edges);
    else @(posedge clk);
    #0.3 rst_n = 1'b1;
    source_rst_n = 1'b1;
  endtask

  // Checks the cycles out of reset: edges E1, E2 and R see no ready and no
  // LLR valid, the access started at release has its access phase at E2 and
  // is extended through R, and it completes at the edge after R.
  task automatic probe_release();
    for (int edge_index = 1; edge_index <= 4; edge_index++) begin
      @(posedge clk);
      if (edge_index <= 3) begin
        check("reset", !pready && !s_ant_tready && !s_chn_tready && !m_llr_tvalid && !irq,
              $sformatf(
              "edge %0d after release: pready %0d ant_tready %0d chn_tready %0d llr_tvalid %0d irq %0d",
              edge_index,
              pready,
              s_ant_tready,
              s_chn_tready,
              m_llr_tvalid,
              irq
              ));
        check("reset", psel && (penable == (edge_index >= 2)), $sformatf(
              "edge %0d after release: APB psel %0d penable %0d", edge_index, psel, penable));
      end else begin
        check("reset", pready && psel && penable, $sformatf(
              "edge after R: pready %0d psel %0d penable %0d, the first access must complete here",
              pready,
              psel,
              penable
              ));
      end
      check("reset", s_chn_tvalid || u_chn.done(), "channel beat not offered out of reset");
    end
    probe_done = 1;
    $display("[tb] case %s: reset release probed, first access completed at the edge after R",
             case_name);
  endtask

  // Rising edges that sampled rst_n low since its last fall
  always @(posedge clk) reset_low_edges <= rst_n ? 0 : reset_low_edges + 1;

  // Waits for every stream to be busy with descriptors queued, then resets.
  // Where the case never gets there, the reset falls at the first LLR beat.
  task automatic cut_by_reset();
    int waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = u_mon.llr_beats > 0 && u_ant.mid_packet() && s_chn_tvalid && queue_level > 0;
    end while (!busy && waited < reset_wait && !case_done);
    if (!busy) begin
      while (u_mon.llr_beats == 0 && !case_done) @(posedge clk);
      $display("[tb] case %s: reset with antenna stream %s, channel stream %s, queue level %0d",
               case_name, u_ant.mid_packet() ? "busy" : "idle", s_chn_tvalid ? "busy" : "idle",
               queue_level);
    end
    check("reset", !case_done, "the case drained before the reset could cut it");
    case ($unsigned(
        seed
    ) % 3)
      0: #0.4 rst_n = 1'b0;
      1: #0.9 rst_n = 1'b0;
      default: #1.6 rst_n = 1'b0;
    endcase
    $display("[tb] case %s: reset at cycle %0d after %0d LLR beats, %0d antenna beats", case_name,
             u_mon.cycle, u_mon.llr_beats, u_mon.ant_beats);

    // The block runs on up to edge A, the second edge that samples rst_n low,
    // and its ports drop just after it.
    repeat (2) @(posedge clk);
    #0.1;
    source_rst_n = 1'b0;
    check("reset", !pready && !s_ant_tready && !s_chn_tready && !m_llr_tvalid && !irq, $sformatf(
          "just after edge A: pready %0d ant_tready %0d chn_tready %0d llr_tvalid %0d irq %0d",
          pready,
          s_ant_tready,
          s_chn_tready,
          m_llr_tvalid,
          irq
          ));
  endtask

  initial begin
    // From a random start a flop whose asynchronous reset input is already low
    // sees no falling edge and takes its reset value only at the first clock
    // edge, so the assertions wait until that edge has passed.
    $assertoff(0, u_dut);
    #0.1 rst_n = 1'b0;
    source_rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1 $asserton(0, u_dut);

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "[tb] +case_dir= is required");
    if (!$value$plusargs("case=%s", case_name)) case_name = case_dir;
    if (!$value$plusargs("sink=%s", sink_mode)) sink_mode = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ant_gap=%d", ant_gap_pct));
    void'($value$plusargs("chn_gap=%d", chn_gap_pct));
    void'($value$plusargs("ant_period=%d", ant_period));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("freeze_len=%d", freeze_len));
    void'($value$plusargs("freeze_every=%d", freeze_every));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("reset_wait=%d", reset_wait));
    void'($value$plusargs("max_latency=%d", max_latency));
    void'($value$plusargs("max_ant_stall=%d", max_ant_stall));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    void'($value$plusargs("power_reset_edges=%d", power_reset_edges));
    reset_test = $test$plusargs("reset_test");
    u_reset_mon.block_name = "bz_central_top";
    u_dut.u_stream_chk.case_name = case_name;
    u_reset_mon.armed = reset_test;
    ant_spread = $test$plusargs("ant_spread");
    u_ant.measure = $test$plusargs("ant_schedule");
    u_ant.burst = $test$plusargs("ant_burst");
    if (sink_mode == "ready") ready_pct = 100;

    load_descriptors({case_dir, "/desc.txt"});
    load_status({case_dir, "/status.txt"});
    load_counters({case_dir, "/counters.txt"});
    load_gaps({case_dir, "/ant_gap.txt"});
    u_ant.load({case_dir, "/ant.txt"});
    u_chn.load({case_dir, "/chn.txt"});
    u_sb.load({case_dir, "/llr.txt"}, case_name);
    $display(
        "[tb] case %s: %0d descriptors, %0d channel beats, %0d antenna beats, %0d LLR beats in %0d blocks, seed %0d, sink %s%s",
        case_name, desc_size.size(), u_chn.beat_data.size(), u_ant.beat_data.size(),
        u_sb.expected_beats(), u_sb.block_count(), seed, sink_mode,
        reset_test ? ", reset test" : "");

    u_ant.configure(ant_period > 0 ? 0 : ant_gap_pct, ant_period, seed * 7 + 1);
    u_chn.configure(chn_gap_pct, 0, seed * 7 + 2);
    if (ant_spread) begin
      u_ant.set_periods(antenna_periods());
      u_ant.set_leads(antenna_leads());
    end
    u_sink.configure(sink_mode, ready_pct, freeze_len, freeze_every, seed * 7 + 3);
    u_mon.watchdog_limit = watchdog;
    u_ant.enable = 1;
    u_chn.enable = 1;

    if (power_reset_edges > 0) begin
      release_reset(power_reset_edges);
      check("reset", reset_low_edges == power_reset_edges, $sformatf(
            "power-up reset held low across %0d rising edges instead of %0d",
            reset_low_edges,
            power_reset_edges
            ));
      $display("[tb] case %s: power-up reset held low across %0d rising edges", case_name,
               reset_low_edges);
    end else begin
      repeat (10) @(posedge clk);
      release_reset();
    end
    u_mon.watchdog_armed = 1;

    if (reset_test) begin
      fork : first_run
        run_case();
      join_none
      cut_by_reset();
      disable first_run;
      u_apb.abort();
      repeat (20) @(posedge clk);
      restart_models();
      release_reset();
      fork
        probe_release();
      join_none
    end

    fork : main_run
      run_case();
      wait (u_mon.watchdog_fired);
      begin
        wait (cycle_limit > 0 && u_mon.cycle >= cycle_limit);
        check("drain", 0, $sformatf("not drained within the cycle limit of %0d", cycle_limit));
      end
    join_any
    disable main_run;

    if (case_done) begin
      repeat (drain_settle) @(posedge clk);
      u_mon.watchdog_armed = 0;
      u_sb.final_check();
      check_counters();
      check_status();
      check_counter_clear();
    end else begin
      if (u_mon.watchdog_fired) begin
        errors++;
        failed_checks["watchdog"]++;
      end
      u_sb.final_check();
    end

    if (reset_test) begin
      check("reset", probe_done, "the reset release was not probed");
      check("reset_timing", u_reset_mon.failures == 0 && u_reset_mon.releases == 2 &&
            u_reset_mon.quiet_edges > 0 && u_reset_mon.changes > 0, $sformatf(
            "%0d port timing failures, %0d releases, %0d edges in reset, %0d output changes",
            u_reset_mon.failures, u_reset_mon.releases, u_reset_mon.quiet_edges, u_reset_mon.changes));
    end

    // targets
    u_mon.report(case_name);
    if (ant_spread) u_ant.report_schedule(case_name);
    if (max_latency > 0)
      check("latency", u_mon.latency_count > 0 && u_mon.latency_max <= max_latency, $sformatf(
            "block latency %0d cycles over %0d blocks, target %0d",
            u_mon.latency_max,
            u_mon.latency_count,
            max_latency
            ));
    if (max_ant_stall >= 0)
      check("backpressure", u_mon.ant_stall_running <= max_ant_stall, $sformatf(
            "antenna backpressure %0d cycles after the first beat, target %0d",
            u_mon.ant_stall_running,
            max_ant_stall
            ));
    if (u_sink.freezes > 0)
      $display(
          "[meas] case %s: %0d sink freezes, %0d stalled LLR cycles",
          case_name,
          u_sink.freezes,
          u_sink.stall_cycles
      );
    if (u_sb.errors > 0) failed_checks["scoreboard"] += u_sb.errors;
    if (u_dut.u_top_chk.failures > 0) failed_checks["checker"] += u_dut.u_top_chk.failures;
    foreach (u_dut.u_stream_chk.failed[name])
      failed_checks[name] += u_dut.u_stream_chk.failed[name];
    errors += u_sb.errors + u_dut.u_top_chk.failures + u_dut.u_stream_chk.failures;
    if (errors == 0) begin
      $display("[tb] case %s: PASSED", case_name);
    end else begin
      failed_list = "";
      foreach (failed_checks[name]) failed_list = {failed_list, " ", name};
      $display("[tb] case %s: FAILED, %0d errors", case_name, errors);
      $display("[tb] case %s: failed checks:%s", case_name, failed_list);
    end
    $finish;
  end

endmodule
