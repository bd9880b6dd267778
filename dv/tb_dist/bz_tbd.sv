// Top-level testbench of the distributed build
`timescale 1ns / 1ps

module bz_tbd;

  `include "bz_regs.vh"

  localparam int NumUnits = 4;
  localparam int QueueDepth = 4;
  localparam int PollGap = 16;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // The radio units go idle only once the block is in reset, so frames are
  // still offered in the cycles between the fall of rst_n and edge A.
  logic source_rst_n = 1'b1;

  // 480 MHz, period 2.083 ns
  always begin
    #1.042 clk = 1'b1;
    #1.041 clk = 1'b0;
  end

  always @(negedge clk) bz_tbd_pkg::cycle++;

  // DUT ports
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           11:0] paddr;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  logic [   NumUnits-1:0] s_ru_tvalid;
  logic [   NumUnits-1:0] s_ru_tready;
  logic [64*NumUnits-1:0] s_ru_tdata;
  logic [   NumUnits-1:0] s_ru_tlast;
  logic                   m_llr_tvalid;
  logic                   m_llr_tready;
  logic [           63:0] m_llr_tdata;
  logic [            2:0] m_llr_tid;
  logic [            8:0] m_llr_tuser;
  logic                   m_llr_tlast;

  bz_distributed_top u_dut (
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
      .s_ru_tvalid (s_ru_tvalid),
      .s_ru_tready (s_ru_tready),
      .s_ru_tdata  (s_ru_tdata),
      .s_ru_tlast  (s_ru_tlast),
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

  bz_tbd_ru_src #(
      .UNIT(0)
  ) u_ru0 (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_ru_tvalid[0]),
      .tready(s_ru_tready[0]),
      .tdata (s_ru_tdata[63:0]),
      .tlast (s_ru_tlast[0])
  );

  bz_tbd_ru_src #(
      .UNIT(1)
  ) u_ru1 (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_ru_tvalid[1]),
      .tready(s_ru_tready[1]),
      .tdata (s_ru_tdata[127:64]),
      .tlast (s_ru_tlast[1])
  );

  bz_tbd_ru_src #(
      .UNIT(2)
  ) u_ru2 (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_ru_tvalid[2]),
      .tready(s_ru_tready[2]),
      .tdata (s_ru_tdata[191:128]),
      .tlast (s_ru_tlast[2])
  );

  bz_tbd_ru_src #(
      .UNIT(3)
  ) u_ru3 (
      .clk   (clk),
      .rst_n (source_rst_n),
      .tvalid(s_ru_tvalid[3]),
      .tready(s_ru_tready[3]),
      .tdata (s_ru_tdata[255:192]),
      .tlast (s_ru_tlast[3])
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

  // port rules
  property llr_held;
    @(posedge clk) disable iff (!rst_n) m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(
        {m_llr_tdata, m_llr_tid, m_llr_tuser, m_llr_tlast}
    );
  endproperty
  a_llr_held :
  assert property (llr_held)
  else $error("[tbd] LLR beat changed or dropped while held by backpressure");

  // Ports quiet from edge A to edge R and changing only at rising edges
  bz_tb_reset_mon #(
      .Width(6),
      .Names("irq s_ru_tready[3:0] m_llr_tvalid")
  ) u_reset_mon (
      .clk       (clk),
      .rst_n     (rst_n),
      .pready    (pready),
      .handshakes({irq, s_ru_tready, m_llr_tvalid}),
      .pslverr   (pslverr)
  );

  // run settings
  string        case_dir;
  string        case_name;
  string        sink_mode;
  int           seed = 1;
  int           ready_pct = 70;
  int           watchdog = 20000;
  int           drain_settle = 200;
  int           cycle_limit = 0;
  int           late_timeout = 4096;
  int           ru_span_limit = 0;
  bit           reset_test = 0;
  int           reset_wait = 200000;
  int           power_reset_edges = 0;
  string        ru_pace = "";
  int           ru_lead = -1;
  int           max_latency = 0;
  int           max_ru_stall = -1;

  // case files
  logic  [31:0] desc_size           [ $];
  logic  [31:0] desc_iter           [ $];
  logic  [31:0] desc_mod            [ $];
  logic  [31:0] desc_noise          [ $];
  bit           desc_reject         [ $];
  string        counter_name        [ $];
  int           counter_value       [ $];
  int           status_lines = 0;
  logic  [31:0] status_last         [18];

  // Progress bounds, each on one rise of irq with only RU_LATE enabled. A
  // bound from a header counts from the first header of the frame or of a
  // later one, a bound from a rise from the rise before.
  int           bound_rise          [ $];
  int           bound_order         [ $];
  int           bound_min           [ $];
  int           bound_max           [ $];
  int           bound_start         [ $];
  int           rises_needed = 0;
  int           late_rise           [ $];
  bit           irq_seen = 0;

  // progress
  int           errors = 0;
  int           accepted = 0;
  int           queue_level = 0;
  bit           case_done = 0;
  int           ru_beats = 0;
  int           llr_beats = 0;
  int           idle_cycles = 0;
  bit           watchdog_fired = 0;

  task automatic check(input bit condition, input string text);
    if (!condition) begin
      errors++;
      $error("[tbd] case %s: %s", case_name, text);
    end
  endtask

  // case file loading
  import bz_tb_text_pkg::split_line;

  task automatic load_descriptors(input string path);
    int fd;
    string line;
    string words[$];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[tbd] cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() < 4 || words.size() > 5 || (words.size() == 5 && words[4] != "E"))
        $fatal(1, "[tbd] malformed descriptor line %0d in %s", desc_size.size() + 1, path);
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
    if (fd == 0) $fatal(1, "[tbd] cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 18)
        $fatal(1, "[tbd] malformed status line %0d in %s", status_lines + 1, path);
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
    if (fd == 0) $fatal(1, "[tbd] cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2) $fatal(1, "[tbd] malformed counter line in %s: %s", path, line);
      counter_name.push_back(words[0]);
      counter_value.push_back(words[1].atoi());
    end
    $fclose(fd);
  endtask

  // Timing of the radio units: timeout, jitter, gap, skew per unit and the
  // frames that are held back, stalled or gated on another unit.
  task automatic load_timing(input string path);
    int fd;
    string line;
    string words[$];
    int unit;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[tbd] cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      split_line(line, words);
      if (words.size() == 0) continue;
      case (words[0])
        "timeout": late_timeout = words[1].atoi();
        "cycle_limit": cycle_limit = words[1].atoi();
        "ru_span": ru_span_limit = words[1].atoi();
        "jitter": begin
          u_ru0.jitter = words[1].atoi();
          u_ru1.jitter = words[1].atoi();
          u_ru2.jitter = words[1].atoi();
          u_ru3.jitter = words[1].atoi();
        end
        "gap": begin
          u_ru0.gap_pct = words[1].atoi();
          u_ru1.gap_pct = words[1].atoi();
          u_ru2.gap_pct = words[1].atoi();
          u_ru3.gap_pct = words[1].atoi();
        end
        "skew": begin
          unit = words[1].atoi();
          case (unit)
            0: u_ru0.skew = words[2].atoi();
            1: u_ru1.skew = words[2].atoi();
            2: u_ru2.skew = words[2].atoi();
            3: u_ru3.skew = words[2].atoi();
            default: $fatal(1, "[tbd] skew of unit %0d in %s", unit, path);
          endcase
        end
        "dribble": begin
          if (words.size() != 9) $fatal(1, "[tbd] malformed dribble line in %s: %s", path, line);
          unit = words[1].atoi();
          case (unit)
            0:
            u_ru0.set_dribble(words[2].atoi(), words[3].atoi(), words[4].atoi(), words[5].atoi(),
                              words[6].atoi(), words[7].atoi(), words[8].atoi());
            1:
            u_ru1.set_dribble(words[2].atoi(), words[3].atoi(), words[4].atoi(), words[5].atoi(),
                              words[6].atoi(), words[7].atoi(), words[8].atoi());
            2:
            u_ru2.set_dribble(words[2].atoi(), words[3].atoi(), words[4].atoi(), words[5].atoi(),
                              words[6].atoi(), words[7].atoi(), words[8].atoi());
            3:
            u_ru3.set_dribble(words[2].atoi(), words[3].atoi(), words[4].atoi(), words[5].atoi(),
                              words[6].atoi(), words[7].atoi(), words[8].atoi());
            default: $fatal(1, "[tbd] dribble of unit %0d in %s", unit, path);
          endcase
        end
        "release": begin
          if (words.size() != 4) $fatal(1, "[tbd] malformed release line in %s: %s", path, line);
          unit = words[1].atoi();
          case (unit)
            0: u_ru0.set_release(words[2].atoi(), words[3].atoi());
            1: u_ru1.set_release(words[2].atoi(), words[3].atoi());
            2: u_ru2.set_release(words[2].atoi(), words[3].atoi());
            3: u_ru3.set_release(words[2].atoi(), words[3].atoi());
            default: $fatal(1, "[tbd] release of unit %0d in %s", unit, path);
          endcase
        end
        "bound_header": begin
          if (words.size() != 7) $fatal(1, "[tbd] malformed bound line in %s: %s", path, line);
          bound_order.push_back(frame_order(words[1].atoi(), words[2].atoi(), words[3].atoi()));
          bound_rise.push_back(words[4].atoi());
          bound_min.push_back(words[5].atoi());
          bound_max.push_back(words[6].atoi());
          bound_start.push_back(-1);
        end
        "bound_rise": begin
          if (words.size() != 4) $fatal(1, "[tbd] malformed bound line in %s: %s", path, line);
          if (words[1].atoi() < 1) $fatal(1, "[tbd] bound_rise needs a rise before it: %s", line);
          bound_order.push_back(-1);
          bound_rise.push_back(words[1].atoi());
          bound_min.push_back(words[2].atoi());
          bound_max.push_back(words[3].atoi());
          bound_start.push_back(-1);
        end
        "frame": begin
          if (words.size() != 10) $fatal(1, "[tbd] malformed frame line in %s: %s", path, line);
          unit = words[1].atoi();
          case (unit)
            0:
            u_ru0.set_frame(words[2].atoi(), words[3].atoi(), words[4].atoi(), words[5].atoi(),
                            words[6].atoi(), words[7].atoi(), words[8].atoi(), words[9].atoi());
            1:
            u_ru1.set_frame(words[2].atoi(), words[3].atoi(), words[4].atoi(), words[5].atoi(),
                            words[6].atoi(), words[7].atoi(), words[8].atoi(), words[9].atoi());
            2:
            u_ru2.set_frame(words[2].atoi(), words[3].atoi(), words[4].atoi(), words[5].atoi(),
                            words[6].atoi(), words[7].atoi(), words[8].atoi(), words[9].atoi());
            3:
            u_ru3.set_frame(words[2].atoi(), words[3].atoi(), words[4].atoi(), words[5].atoi(),
                            words[6].atoi(), words[7].atoi(), words[8].atoi(), words[9].atoi());
            default: $fatal(1, "[tbd] frame of unit %0d in %s", unit, path);
          endcase
        end
        default: $fatal(1, "[tbd] unknown timing line in %s: %s", path, line);
      endcase
    end
    $fclose(fd);
    foreach (bound_rise[i]) if (bound_rise[i] + 1 > rises_needed) rises_needed = bound_rise[i] + 1;
  endtask

  // Queue position of a frame within the case, slots being told apart by tag
  function automatic int frame_order(input int tag, input int kind, input int blk);
    return 16 * tag + (kind == 1 ? 1 + blk : 0);
  endfunction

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
        "ERR_DESC":   return BZ_R_ERR_DESC;
        "ERR_ANT":    return BZ_R_ERR_ANT;
        "ERR_CHAN":   return BZ_R_ERR_CHAN;
        "SLOTS_DONE": return BZ_R_SLOTS_DONE;
        default:      return -1;
      endcase
    end
    case (base)
      "RU_LATE":  if (index < NumUnits) return BZ_R_RU_LATE0 + 4 * index;
      "RU_FRAME": if (index < NumUnits) return BZ_R_RU_FRAME0 + 4 * index;
      "LLR_SAT":  return BZ_R_LLR_SAT0 + 4 * index;
      "PIVOT":    return BZ_R_PIVOT0 + 4 * index;
      default:    ;
    endcase
    return -1;
  endfunction

  // register access
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 0);
    bit err;
    u_apb.write(addr, data, err);
    check(err == expect_error, $sformatf(
          "write 0x%03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_error));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 0);
    bit err;
    u_apb.read(addr, data, err);
    check(err == expect_error, $sformatf(
          "read 0x%03h: PSLVERR %0d, expected %0d", addr, err, expect_error));
  endtask

  task automatic read_queue();
    logic [31:0] value;
    reg_read(BZ_R_QUEUE, value);
    queue_level = value[2:0];
    check(value[2:0] <= QueueDepth, $sformatf("QUEUE level %0d", value[2:0]));
    check(value[7:4] == accepted % 16, $sformatf(
          "QUEUE next tag %0d after %0d accepted pushes", value[7:4], accepted));
  endtask

  task automatic setup_registers();
    logic [31:0] value;
    reg_read(BZ_R_BUILD, value);
    check(value[0] == 1'b1, $sformatf("BUILD reads %08h in the distributed build", value));
    reg_read(BZ_R_LATE_TIMEOUT, value);
    check(value[15:0] == 16'd4096, $sformatf("LATE_TIMEOUT reset value %0d", value[15:0]));
    reg_write(BZ_R_LATE_TIMEOUT, late_timeout);
    reg_read(BZ_R_LATE_TIMEOUT, value);
    check(value[15:0] == late_timeout[15:0], $sformatf(
          "LATE_TIMEOUT reads %0d after writing %0d", value[15:0], late_timeout));
    if (rises_needed > 0) reg_write(BZ_R_IRQ_ENABLE, 1 << BZ_IRQ_RU_LATE);
    else reg_write(BZ_R_IRQ_ENABLE, (1 << BZ_IRQ_W) - 1);
  endtask

  task automatic push_one(input int i);
    bit err;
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
    check(err == desc_reject[i], $sformatf(
          "descriptor %0d: PSLVERR %0d, expected %0d", i, err, desc_reject[i]));
    if (!err) accepted++;
  endtask

  function automatic bit sources_done();
    return u_ru0.done() && u_ru1.done() && u_ru2.done() && u_ru3.done();
  endfunction

  task automatic start_sources();
    u_ru0.enable = 1;
    u_ru1.enable = 1;
    u_ru2.enable = 1;
    u_ru3.enable = 1;
  endtask

  // The queue holds four slots, so the units start once the first four
  // descriptors are in and the rest follow as slots retire.
  task automatic run_case();
    setup_registers();
    for (int i = 0; i < desc_size.size(); i++) begin
      push_one(i);
      if (accepted == QueueDepth) start_sources();
    end
    start_sources();
    forever begin
      read_queue();
      if (queue_level == 0 && llr_beats >= u_sb.expected_beats() && sources_done()) break;
      // Count a rise that the edge monitor has not recorded yet, because the
      // loop and the monitor wake on the same edge in either order.
      if (irq && late_rise.size() + !irq_seen < rises_needed)
        reg_write(BZ_R_IRQ_STATUS, 1 << BZ_IRQ_RU_LATE);
      repeat (PollGap) @(posedge clk);
    end
    if (rises_needed > 0) reg_write(BZ_R_IRQ_ENABLE, (1 << BZ_IRQ_W) - 1);
    case_done = 1;
  endtask

  task automatic check_counters();
    logic [31:0] value;
    int address;
    int late_total;
    int frame_total;
    logic [8:0] expected;
    logic [8:0] known;
    late_total = 0;
    frame_total = 0;
    expected = '0;
    known = '0;
    for (int i = 0; i < counter_name.size(); i++) begin
      address = register_address(counter_name[i]);
      if (address < 0) $fatal(1, "[tbd] unknown register %s in counters.txt", counter_name[i]);
      reg_read(address[11:0], value);
      check(value == counter_value[i], $sformatf(
            "%s reads %0d, expected %0d", counter_name[i], value, counter_value[i]));
      if (counter_name[i].substr(0, 6) == "RU_LATE") late_total += counter_value[i];
      if (counter_name[i].substr(0, 7) == "RU_FRAME") frame_total += counter_value[i];
      if (counter_name[i] == "SLOTS_DONE") begin
        known[BZ_IRQ_SLOT_DONE] = 1;
        expected[BZ_IRQ_SLOT_DONE] = counter_value[i] > 0;
      end
      if (counter_name[i] == "ERR_DESC") begin
        known[BZ_IRQ_DESC_ERR] = 1;
        expected[BZ_IRQ_DESC_ERR] = counter_value[i] > 0;
      end
      if (counter_name[i] == "ERR_ANT") begin
        known[BZ_IRQ_ANT_ERR] = 1;
        expected[BZ_IRQ_ANT_ERR] = counter_value[i] > 0;
      end
      if (counter_name[i] == "ERR_CHAN") begin
        known[BZ_IRQ_CHAN_ERR] = 1;
        expected[BZ_IRQ_CHAN_ERR] = counter_value[i] > 0;
      end
      if (counter_name[i].substr(0, 6) == "LLR_SAT") begin
        known[BZ_IRQ_LLR_SAT] = 1;
        expected[BZ_IRQ_LLR_SAT] |= counter_value[i] > 0;
      end
      if (counter_name[i].substr(0, 4) == "PIVOT") begin
        known[BZ_IRQ_PIVOT] = 1;
        expected[BZ_IRQ_PIVOT] |= counter_value[i] > 0;
      end
    end
    known[BZ_IRQ_RU_LATE] = 1;
    expected[BZ_IRQ_RU_LATE] = late_total > 0;
    known[BZ_IRQ_RU_FRAME] = 1;
    expected[BZ_IRQ_RU_FRAME] = frame_total > 0;

    reg_read(BZ_R_IRQ_STATUS, value);
    check((value[8:0] & known) == (expected & known), $sformatf(
          "IRQ_STATUS reads %03h, expected %03h in bits %03h", value[8:0], expected, known));
    @(posedge clk);
    check(irq == (value[8:0] != 0), $sformatf(
          "irq is %0d with IRQ_STATUS %03h and every source enabled", irq, value[8:0]));

    // Any write clears a counter.
    for (int r = 0; r < NumUnits; r++) begin
      reg_write(BZ_R_RU_LATE0 + 4 * r, 32'h0);
      reg_write(BZ_R_RU_FRAME0 + 4 * r, 32'h0);
      reg_read(BZ_R_RU_LATE0 + 4 * r, value);
      check(value == 0, $sformatf("RU_LATE%0d reads %0d after a write", r, value));
      reg_read(BZ_R_RU_FRAME0 + 4 * r, value);
      check(value == 0, $sformatf("RU_FRAME%0d reads %0d after a write", r, value));
    end
  endtask

  // Span of the radio-unit traffic, first header to last TLAST
  task automatic check_ru_span();
    int first;
    int last;
    first = -1;
    last  = -1;
    for (int r = 0; r < NumUnits; r++) begin
      if (bz_tbd_pkg::header_cycle[r].exists(
              0
          ) && (first < 0 || bz_tbd_pkg::header_cycle[r][0] < first))
        first = bz_tbd_pkg::header_cycle[r][0];
      foreach (bz_tbd_pkg::last_cycle[r][f])
      if (bz_tbd_pkg::last_cycle[r][f] > last) last = bz_tbd_pkg::last_cycle[r][f];
    end
    $display("[tbd] case %s: radio-unit traffic spans %0d cycles", case_name, last - first);
    if (ru_span_limit > 0)
      check(
          last - first <= ru_span_limit, $sformatf(
          "radio-unit traffic spans %0d cycles, limit %0d at line rate", last - first, ru_span_limit
          ));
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
      check(value == (status_lines > 0 ? status_last[2+u] : 0), $sformatf(
            "GAMMA%0d reads %05h, expected %05h", u, value, status_lines > 0 ? status_last[2+u] : 0
            ));
      reg_read(BZ_R_RHO0 + 4 * u, value);
      check(value == (status_lines > 0 ? status_last[10+u] : 0), $sformatf(
            "RHO%0d reads %04h, expected %04h", u, value, status_lines > 0 ? status_last[10+u] : 0
            ));
    end
    reg_read(BZ_R_STATUS_TAG, tag_after);
    check(tag_before == tag_after, $sformatf(
          "STATUS_TAG changed from %08h to %08h after the drain", tag_before, tag_after));
    if (status_lines > 0)
      check(tag_after == {updates, 7'd0, 1'b1, status_last[0][3:0], status_last[1][3:0]}, $sformatf(
            "STATUS_TAG reads %08h, expected tag %0d blk %0d valid, %0d updates",
            tag_after,
            status_last[0],
            status_last[1],
            status_lines
            ));
    else check(tag_after == 0, $sformatf("STATUS_TAG reads %08h with no status update", tag_after));
  endtask

  // Block period of every queued slot, (N + CP) samples at 30.72 Msps on the
  // 480 MHz clock
  task automatic pace_units();
    int periods[$];
    int symbols;
    if (ru_pace != "burst" && ru_pace != "spread")
      $fatal(1, "[tbd] +ru_pace=%s, expected burst or spread", ru_pace);
    for (int i = 0; i < desc_size.size(); i++) begin
      if (desc_reject[i]) continue;
      symbols = (64 << desc_size[i][1:0]) + desc_size[i][16:8];
      periods.push_back((symbols * 125) / 8);
    end
    u_ru0.pace(ru_lead, periods, ru_pace == "spread");
    u_ru1.pace(ru_lead, periods, ru_pace == "spread");
    u_ru2.pace(ru_lead, periods, ru_pace == "spread");
    u_ru3.pace(ru_lead, periods, ru_pace == "spread");
  endtask

  // Radio-unit backpressure, counted on each port from its first accepted
  // beat, and block latency from the last unit's z TLAST of a block to the
  // last LLR beat of that block
  int          ru_stall             [NumUnits];
  int          ru_stall_run         [NumUnits];
  bit          stall_trace = 0;
  bit          ru_started           [NumUnits];
  bit          ru_in_frame          [NumUnits];
  logic [ 8:0] ru_frame_key         [NumUnits];
  int          z_done_cycle         [int];
  bit          llr_open = 0;
  logic [ 8:0] llr_block;
  int          llr_done_cycle;
  int          latency_count = 0;
  int          latency_max = 0;
  longint      latency_sum = 0;
  logic [ 7:0] latency_max_key;

  task automatic restart_measurements();
    for (int r = 0; r < NumUnits; r++) begin
      ru_stall[r] = 0;
      ru_stall_run[r] = 0;
      ru_started[r] = 0;
      ru_in_frame[r] = 0;
    end
    z_done_cycle.delete();
    llr_open = 0;
    latency_count = 0;
    latency_max = 0;
    latency_sum = 0;
  endtask

  initial restart_measurements();

  // An LLR block ends when the next one starts or the case drains, because
  // users of a block interleave.
  task automatic close_llr_block();
    int latency;
    if (!llr_open) return;
    llr_open = 0;
    if (llr_block[8] || !z_done_cycle.exists(llr_block[7:0])) return;
    latency = llr_done_cycle - z_done_cycle[llr_block[7:0]];
    z_done_cycle.delete(llr_block[7:0]);
    $display("[meas] block tag %0d blk %0d latency %0d cycles", llr_block[7:4], llr_block[3:0],
             latency);
    if (latency_count == 0 || latency > latency_max) begin
      latency_max = latency;
      latency_max_key = llr_block[7:0];
    end
    latency_count++;
    latency_sum += latency;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NumUnits; r++) begin
        if (s_ru_tvalid[r] && !s_ru_tready[r] && ru_started[r]) begin
          ru_stall[r]++;
          ru_stall_run[r]++;
        end else if (ru_stall_run[r] > 0) begin
          if (stall_trace)
            $display("[meas] unit %0d held for %0d cycles up to cycle %0d, %s frame tag %0d blk %0d",
                     r, ru_stall_run[r], bz_tbd_pkg::cycle, ru_frame_key[r][8] ? "z" : "G",
                     ru_frame_key[r][7:4], ru_frame_key[r][3:0]);
          ru_stall_run[r] = 0;
        end
        if (s_ru_tvalid[r] && s_ru_tready[r]) begin
          ru_started[r] = 1;
          if (!ru_in_frame[r]) begin
            ru_frame_key[r] = {s_ru_tdata[64*r+:2] == 2'd1, s_ru_tdata[64*r+4+:4],
                               s_ru_tdata[64*r+8+:4]};
            if (s_ru_tdata[64*r+1] == 1'b0) note_header(bz_tbd_pkg::cycle, frame_order(
                                                        s_ru_tdata[64*r+4+:4],
                                                        s_ru_tdata[64*r+:2],
                                                        s_ru_tdata[64*r+8+:4]
                                                        ));
          end
          ru_in_frame[r] = !s_ru_tlast[r];
          if (s_ru_tlast[r] && ru_frame_key[r][8]) begin
            if (!z_done_cycle.exists(ru_frame_key[r][7:0]) ||
                z_done_cycle[ru_frame_key[r][7:0]] < bz_tbd_pkg::cycle)
              z_done_cycle[ru_frame_key[r][7:0]] = bz_tbd_pkg::cycle;
          end
        end
      end
      if (m_llr_tvalid && m_llr_tready) begin
        if (llr_open && m_llr_tuser != llr_block) close_llr_block();
        llr_open = 1;
        llr_block = m_llr_tuser;
        llr_done_cycle = bz_tbd_pkg::cycle;
      end
    end
  end

  // First header of each bound's frame or a later one, and each rise of irq
  function automatic void note_header(input int at, input int order);
    foreach (bound_order[i])
    if (bound_order[i] >= 0 && bound_start[i] < 0 && order >= bound_order[i]) bound_start[i] = at;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rises_needed > 0) begin
      if (irq && !irq_seen) late_rise.push_back(bz_tbd_pkg::cycle);
      irq_seen = irq;
    end
  end

  task automatic check_bounds();
    int from;
    int took;
    foreach (bound_rise[i]) begin
      if (bound_rise[i] >= late_rise.size()) begin
        check(0, $sformatf("bound %0d: irq rose %0d times, rise %0d is missing", i,
                           late_rise.size(), bound_rise[i]));
        continue;
      end
      from = bound_order[i] >= 0 ? bound_start[i] : late_rise[bound_rise[i]-1];
      if (from < 0) begin
        check(0, $sformatf("bound %0d: no header of its frame or a later one was seen", i));
        continue;
      end
      took = late_rise[bound_rise[i]] - from;
      $display("[bound] case %s: RU_LATE rise %0d at cycle %0d, %0d cycles after %s, limits %0d to %0d",
               case_name, bound_rise[i], late_rise[bound_rise[i]], took,
               bound_order[i] >= 0 ? "the first header" : "the rise before", bound_min[i],
               bound_max[i]);
      check(took >= bound_min[i] && took <= bound_max[i], $sformatf(
            "bound %0d: rise %0d came %0d cycles after its reference, limits %0d to %0d", i,
            bound_rise[i], took, bound_min[i], bound_max[i]));
    end
  endtask

  function automatic int max_of4(input int a, input int b, input int c, input int d);
    int m;
    m = a;
    if (b > m) m = b;
    if (c > m) m = c;
    if (d > m) m = d;
    return m;
  endfunction

  task automatic report_measurements();
    int stall_total;
    close_llr_block();
    stall_total = 0;
    for (int r = 0; r < NumUnits; r++) stall_total += ru_stall[r];
    $display(
        "[meas] case %s: radio-unit backpressure %0d cycles after the first beat (units %0d %0d %0d %0d)",
        case_name, stall_total, ru_stall[0], ru_stall[1], ru_stall[2], ru_stall[3]);
    if (ru_pace != "")
      $display(
          "[meas] case %s: %s pacing, z frames behind their release %0d %0d %0d %0d, by at most %0d cycles",
          case_name, ru_pace, u_ru0.pace_late_frames, u_ru1.pace_late_frames,
          u_ru2.pace_late_frames, u_ru3.pace_late_frames, max_of4(
          u_ru0.pace_late_max, u_ru1.pace_late_max, u_ru2.pace_late_max, u_ru3.pace_late_max));
    if (latency_count > 0)
      $display(
          "[meas] case %s: block latency over %0d blocks: mean %0d, max %0d (tag %0d blk %0d)",
          case_name,
          latency_count,
          latency_sum / latency_count,
          latency_max,
          latency_max_key[7:4],
          latency_max_key[3:0]
      );
    else $display("[meas] case %s: no block latency measured", case_name);
    if (max_latency > 0)
      check(latency_count > 0 && latency_max <= max_latency, $sformatf(
            "block latency %0d cycles over %0d blocks, target %0d",
            latency_max,
            latency_count,
            max_latency
            ));
    if (max_ru_stall >= 0)
      check(stall_total <= max_ru_stall, $sformatf(
            "radio-unit backpressure %0d cycles after the first beat, target %0d",
            stall_total,
            max_ru_stall
            ));
  endtask

  task automatic restart_models();
    restart_measurements();
    accepted = 0;
    queue_level = 0;
    case_done = 0;
    llr_beats = 0;
    ru_beats = 0;
    idle_cycles = 0;
    u_ru0.restart();
    u_ru1.restart();
    u_ru2.restart();
    u_ru3.restart();
    bz_tbd_pkg::clear();
    u_sb.restart();
  endtask

  function automatic bit units_mid_frame();
    return u_ru0.mid_frame() || u_ru1.mid_frame() || u_ru2.mid_frame() || u_ru3.mid_frame();
  endfunction

  // Waits until LLRs flow while a radio unit is inside a frame, then resets
  // a third of a period after an edge. The ports must hold up to edge A and
  // drop just after it.
  task automatic cut_by_reset();
    int waited;
    waited = 0;
    while (!(llr_beats > 0 && units_mid_frame() && queue_level > 0) && waited < reset_wait &&
           !case_done) begin
      @(posedge clk);
      waited++;
    end
    check(!case_done, "the case drained before the reset could cut it");
    #0.7 rst_n = 1'b0;
    $display("[tbd] case %s: reset at cycle %0d after %0d LLR beats and %0d RU beats", case_name,
             bz_tbd_pkg::cycle, llr_beats, ru_beats);
    repeat (2) @(posedge clk);
    #0.1;
    source_rst_n = 1'b0;
    check(!pready && s_ru_tready == 0 && !m_llr_tvalid && !irq, $sformatf(
          "just after edge A: pready %0d ru_tready %b llr_tvalid %0d irq %0d",
          pready,
          s_ru_tready,
          m_llr_tvalid,
          irq
          ));
  endtask

  // The first access after the release starts at once. Edges 1, 2 and R
  // after the release see no ready and no LLR valid, and the access, extended
  // through R, completes at the edge after R.
  task automatic probe_release();
    for (int edge_index = 1; edge_index <= 4; edge_index++) begin
      @(posedge clk);
      if (edge_index <= 3) begin
        check(!pready && s_ru_tready == 0 && !m_llr_tvalid && !irq, $sformatf(
              "edge %0d after release: pready %0d ru_tready %b llr_tvalid %0d irq %0d",
              edge_index,
              pready,
              s_ru_tready,
              m_llr_tvalid,
              irq
              ));
        check(psel && (penable == (edge_index >= 2)), $sformatf(
              "edge %0d after release: APB psel %0d penable %0d", edge_index, psel, penable));
      end else begin
        check(pready && psel && penable, $sformatf(
              "edge after R: pready %0d psel %0d penable %0d, the first access must complete here",
              pready,
              psel,
              penable
              ));
      end
    end
  endtask

  // Watchdog on stream progress. APB polls do not count, because the drain
  // loop polls for ever.
  always @(posedge clk) begin
    if (rst_n) begin
      if (|(s_ru_tvalid & s_ru_tready) || (m_llr_tvalid && m_llr_tready)) idle_cycles = 0;
      else idle_cycles++;
      ru_beats += $countones(s_ru_tvalid & s_ru_tready);
      if (m_llr_tvalid && m_llr_tready) llr_beats++;
      if (idle_cycles > watchdog && !case_done && !watchdog_fired) begin
        watchdog_fired = 1;
        $error(
            "[tbd] case %s: no stream beat for %0d cycles, %0d of %0d RU frames sent", case_name,
            watchdog, u_ru0.frames_sent + u_ru1.frames_sent + u_ru2.frames_sent + u_ru3.frames_sent,
            u_ru0.frame_count() + u_ru1.frame_count() + u_ru2.frame_count() + u_ru3.frame_count());
      end
    end
  end

  // Rising edges that sampled rst_n low since its last fall
  int reset_low_edges = 0;
  always @(posedge clk) reset_low_edges <= rst_n ? 0 : reset_low_edges + 1;

  initial begin
    // From a random start a flop whose asynchronous reset input is already low
    // sees no falling edge, so the assertions wait for the first clock edge.
    $assertoff(0, u_dut);
    #0.1 rst_n = 1'b0;
    source_rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1 $asserton(0, u_dut);

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "[tbd] +case_dir= is required");
    if (!$value$plusargs("case=%s", case_name)) case_name = case_dir;
    if (!$value$plusargs("sink=%s", sink_mode)) sink_mode = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("power_reset_edges=%d", power_reset_edges));
    if (sink_mode == "ready") ready_pct = 100;
    reset_test = $test$plusargs("reset_test");
    u_reset_mon.block_name = "bz_distributed_top";
    u_dut.u_port_chk.case_name = case_name;
    u_reset_mon.armed = reset_test;
    void'($value$plusargs("max_errors=%d", u_sb.max_errors));
    void'($value$plusargs("ru_pace=%s", ru_pace));
    void'($value$plusargs("ru_lead=%d", ru_lead));
    void'($value$plusargs("max_latency=%d", max_latency));
    void'($value$plusargs("max_ru_stall=%d", max_ru_stall));
    stall_trace = $test$plusargs("ru_trace");
    if ($test$plusargs("ru_trace")) begin
      u_ru0.trace = 1;
      u_ru1.trace = 1;
      u_ru2.trace = 1;
      u_ru3.trace = 1;
    end

    load_descriptors({case_dir, "/desc.txt"});
    load_status({case_dir, "/status.txt"});
    load_counters({case_dir, "/counters.txt"});
    u_ru0.load({case_dir, "/ru0.txt"});
    u_ru1.load({case_dir, "/ru1.txt"});
    u_ru2.load({case_dir, "/ru2.txt"});
    u_ru3.load({case_dir, "/ru3.txt"});
    load_timing({case_dir, "/timing.txt"});
    if (ru_pace != "") pace_units();
    u_sb.load({case_dir, "/llr.txt"}, case_name);
    if (watchdog < 4 * late_timeout + 10000) watchdog = 4 * late_timeout + 10000;
    $display("[tbd] case %s: %0d descriptors, RU beats %0d %0d %0d %0d, LATE_TIMEOUT %0d",
             case_name, desc_size.size(), u_ru0.beat_data.size(), u_ru1.beat_data.size(),
             u_ru2.beat_data.size(), u_ru3.beat_data.size(), late_timeout);
    $display("[tbd] case %s: %0d LLR beats in %0d blocks, seed %0d, sink %s", case_name,
             u_sb.expected_beats(), u_sb.block_count(), seed, sink_mode);

    u_ru0.rng = seed * 11 + 1;
    u_ru1.rng = seed * 11 + 2;
    u_ru2.rng = seed * 11 + 3;
    u_ru3.rng = seed * 11 + 4;
    u_sink.configure(sink_mode, ready_pct, 0, 1, seed * 11 + 5);
    bz_tbd_pkg::clear();

    // A short power-up reset holds rst_n low across exactly that many rising
    // edges, counted from its fall, and releases it just after the last one.
    if (power_reset_edges > 0) begin
      wait (reset_low_edges >= power_reset_edges);
    end else begin
      repeat (10) @(posedge clk);
      @(posedge clk);
    end
    #0.3 rst_n = 1'b1;
    source_rst_n = 1'b1;
    if (power_reset_edges > 0) begin
      check(reset_low_edges == power_reset_edges, $sformatf(
            "power-up reset held low across %0d rising edges instead of %0d",
            reset_low_edges,
            power_reset_edges
            ));
      $display("[tbd] case %s: power-up reset held low across %0d rising edges", case_name,
               reset_low_edges);
    end

    if (reset_test) begin
      fork : first_run
        run_case();
      join_none
      cut_by_reset();
      disable first_run;
      u_apb.abort();
      repeat (20) @(posedge clk);
      restart_models();
      @(posedge clk);
      #0.3 rst_n = 1'b1;
      source_rst_n = 1'b1;
      fork
        probe_release();
      join_none
    end

    fork : main_run
      run_case();
      wait (watchdog_fired);
      begin
        wait (cycle_limit > 0 && bz_tbd_pkg::cycle >= cycle_limit);
        check(0, $sformatf("not drained within the cycle limit of %0d", cycle_limit));
      end
    join_any
    disable main_run;

    if (case_done) begin
      repeat (drain_settle) @(posedge clk);
      u_sb.final_check();
      check_counters();
      check_status();
      check_ru_span();
      check_bounds();
    end else begin
      if (watchdog_fired) errors++;
      u_sb.final_check();
    end
    report_measurements();
    if (reset_test)
      check(u_reset_mon.failures == 0 && u_reset_mon.releases == 2 && u_reset_mon.quiet_edges > 0 &&
            u_reset_mon.changes > 0, $sformatf(
            "%0d port timing failures, %0d releases, %0d edges in reset, %0d output changes",
            u_reset_mon.failures, u_reset_mon.releases, u_reset_mon.quiet_edges, u_reset_mon.changes));

    $display("[tbd] case %s: %0d cycles, %0d RU beats, %0d LLR beats, %0d stalled LLR cycles",
             case_name, bz_tbd_pkg::cycle, ru_beats, llr_beats, u_sink.stall_cycles);
    errors += u_sb.errors + u_dut.u_port_chk.failures;
    if (errors == 0) $display("[tbd] case %s: PASSED", case_name);
    else $display("[tbd] case %s: FAILED, %0d errors", case_name, errors);
    $finish;
  end

endmodule
