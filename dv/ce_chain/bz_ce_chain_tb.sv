// Chained testbench of the estimator feeding the detector
`timescale 1ns / 1ps

module bz_ce_chain_tb;

  `include "bz_regs.vh"
  `include "bz_ce_regs.vh"

  localparam int QueueDepth = 4;
  localparam int PollGap = 8;
  localparam int DrainSettle = 200;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // 480 MHz
  always begin
    #1.042 clk = 1'b1;
    #1.041 clk = 1'b0;
  end

  // estimator APB and pilots
  logic         ce_psel;
  logic         ce_penable;
  logic         ce_pwrite;
  logic [ 11:0] ce_paddr;
  logic [ 31:0] ce_pwdata;
  logic [  3:0] ce_pstrb;
  logic [  2:0] ce_pprot;
  logic [ 31:0] ce_prdata;
  logic         ce_pready;
  logic         ce_pslverr;
  logic         ce_irq;
  logic         s_pil_tvalid;
  logic         s_pil_tready;
  logic [255:0] s_pil_tdata;
  logic [  7:0] s_pil_tuser;
  logic         s_pil_tlast;

  // channel estimates, estimator to detector
  logic         chn_tvalid;
  logic         chn_tready;
  logic [255:0] chn_tdata;
  logic [  3:0] chn_tuser;
  logic         chn_tlast;

  // detector APB, antennas and LLRs
  logic         det_psel;
  logic         det_penable;
  logic         det_pwrite;
  logic [ 11:0] det_paddr;
  logic [ 31:0] det_pwdata;
  logic [  3:0] det_pstrb;
  logic [  2:0] det_pprot;
  logic [ 31:0] det_prdata;
  logic         det_pready;
  logic         det_pslverr;
  logic         det_irq;
  logic         s_ant_tvalid;
  logic         s_ant_tready;
  logic [255:0] s_ant_tdata;
  logic [  7:0] s_ant_tuser;
  logic         s_ant_tlast;
  logic         m_llr_tvalid;
  logic         m_llr_tready;
  logic [ 63:0] m_llr_tdata;
  logic [  2:0] m_llr_tid;
  logic [  8:0] m_llr_tuser;
  logic         m_llr_tlast;

  bz_ce_top u_ce (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (ce_psel),
      .penable     (ce_penable),
      .pwrite      (ce_pwrite),
      .paddr       (ce_paddr),
      .pwdata      (ce_pwdata),
      .pstrb       (ce_pstrb),
      .pprot       (ce_pprot),
      .prdata      (ce_prdata),
      .pready      (ce_pready),
      .pslverr     (ce_pslverr),
      .irq         (ce_irq),
      .s_pil_tvalid(s_pil_tvalid),
      .s_pil_tready(s_pil_tready),
      .s_pil_tdata (s_pil_tdata),
      .s_pil_tuser (s_pil_tuser),
      .s_pil_tlast (s_pil_tlast),
      .m_chn_tvalid(chn_tvalid),
      .m_chn_tready(chn_tready),
      .m_chn_tdata (chn_tdata),
      .m_chn_tuser (chn_tuser),
      .m_chn_tlast (chn_tlast)
  );

  bz_central_top u_det (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (det_psel),
      .penable     (det_penable),
      .pwrite      (det_pwrite),
      .paddr       (det_paddr),
      .pwdata      (det_pwdata),
      .pstrb       (det_pstrb),
      .pprot       (det_pprot),
      .prdata      (det_prdata),
      .pready      (det_pready),
      .pslverr     (det_pslverr),
      .irq         (det_irq),
      .s_ant_tvalid(s_ant_tvalid),
      .s_ant_tready(s_ant_tready),
      .s_ant_tdata (s_ant_tdata),
      .s_ant_tuser (s_ant_tuser),
      .s_ant_tlast (s_ant_tlast),
      .s_chn_tvalid(chn_tvalid),
      .s_chn_tready(chn_tready),
      .s_chn_tdata (chn_tdata),
      .s_chn_tuser (chn_tuser),
      .s_chn_tlast (chn_tlast),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tdata (m_llr_tdata),
      .m_llr_tid   (m_llr_tid),
      .m_llr_tuser (m_llr_tuser),
      .m_llr_tlast (m_llr_tlast)
  );

  // bus-functional models
  bz_tb_apb_master u_ce_apb (
      .clk    (clk),
      .psel   (ce_psel),
      .penable(ce_penable),
      .pwrite (ce_pwrite),
      .paddr  (ce_paddr),
      .pwdata (ce_pwdata),
      .pstrb  (ce_pstrb),
      .pprot  (ce_pprot),
      .prdata (ce_prdata),
      .pready (ce_pready),
      .pslverr(ce_pslverr)
  );

  bz_tb_apb_master u_det_apb (
      .clk    (clk),
      .psel   (det_psel),
      .penable(det_penable),
      .pwrite (det_pwrite),
      .paddr  (det_paddr),
      .pwdata (det_pwdata),
      .pstrb  (det_pstrb),
      .pprot  (det_pprot),
      .prdata (det_prdata),
      .pready (det_pready),
      .pslverr(det_pslverr)
  );

  bz_ce_tb_pil_src u_pil (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_pil_tvalid),
      .tready(s_pil_tready),
      .tdata (s_pil_tdata),
      .tuser (s_pil_tuser),
      .tlast (s_pil_tlast)
  );

  bz_tb_axis_src #(
      .DATA_W(256),
      .USER_W(8),
      .NAME  ("ant")
  ) u_ant (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_ant_tvalid),
      .tready(s_ant_tready),
      .tdata (s_ant_tdata),
      .tuser (s_ant_tuser),
      .tlast (s_ant_tlast)
  );

  // channel beats and status entries against the estimator's model
  bz_ce_tb_sb u_link_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(chn_tvalid),
      .tready(chn_tready),
      .tdata (chn_tdata),
      .tuser (chn_tuser),
      .tlast (chn_tlast)
  );

  bz_tb_llr_sink u_sink (
      .clk   (clk),
      .tvalid(m_llr_tvalid),
      .tready(m_llr_tready),
      .tlast (m_llr_tlast)
  );

  // LLRs against the detector's model run on the estimator model's output
  bz_tb_llr_sb u_llr_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_llr_tvalid),
      .tready(m_llr_tready),
      .tdata (m_llr_tdata),
      .tid   (m_llr_tid),
      .tuser (m_llr_tuser),
      .tlast (m_llr_tlast)
  );

  // run settings
  string        case_dir;
  string        case_name;
  string        sink_mode;
  int           seed = 1;
  int           ready_pct = 70;
  int           ant_gap_pct = 10;
  int           cycle_limit = 0;
  int           idle_limit = 100000;

  // script
  string        script_line  [$];
  int           script_number[$];
  int           pc = 0;

  // progress
  int           errors = 0;
  int           cycle = 0;
  int           idle_cycles = 0;
  int           checks = 0;
  int           ce_pushes = 0;
  int           det_pushes = 0;
  int           erased_slots = 0;
  bit           case_done = 0;
  logic  [15:0] noise_held = 16'h0;
  logic  [15:0] noise_queue[$];

  task automatic check(input bit condition, input string text);
    if (!condition) begin
      errors++;
      $error("[tb] case %s: %s", case_name, text);
    end
  endtask

  // cycle count and idle watchdog over all four streams
  always @(posedge clk) begin
    cycle++;
    if ((s_pil_tvalid && s_pil_tready) || (chn_tvalid && chn_tready) ||
        (s_ant_tvalid && s_ant_tready) || (m_llr_tvalid && m_llr_tready))
      idle_cycles = 0;
    else idle_cycles++;
  end

  // case files
  import bz_tb_text_pkg::split_line;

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

  // Register names as the two interface specifications give them
  function automatic int ce_address(input string name);
    case (name)
      "ID":         return CE_R_ID;
      "QUEUE":      return CE_R_QUEUE;
      "STATUS":     return CE_R_STATUS;
      "IRQ_STATUS": return CE_R_IRQ_STATUS;
      "IRQ_ENABLE": return CE_R_IRQ_ENABLE;
      "ERR_DESC":   return CE_R_ERR_DESC;
      "ERR_PIL":    return CE_R_ERR_PIL;
      "SLOTS_DONE": return CE_R_SLOTS_DONE;
      default: begin
        if (name.len() == 8 && name.substr(0, 6) == "EST_SAT" && name[7] >= "0" && name[7] <= "7")
          return CE_R_EST_SAT0 + 4 * (name[7] - "0");
        return -1;
      end
    endcase
  endfunction

  function automatic int det_address(input string name);
    case (name)
      "ID":         return BZ_R_ID;
      "QUEUE":      return BZ_R_QUEUE;
      "IRQ_STATUS": return BZ_R_IRQ_STATUS;
      "ERR_DESC":   return BZ_R_ERR_DESC;
      "ERR_ANT":    return BZ_R_ERR_ANT;
      "ERR_CHAN":   return BZ_R_ERR_CHAN;
      "SLOTS_DONE": return BZ_R_SLOTS_DONE;
      default: begin
        if (name.len() == 8 && name.substr(0, 6) == "LLR_SAT" && name[7] >= "0" && name[7] <= "7")
          return BZ_R_LLR_SAT0 + 4 * (name[7] - "0");
        if (name.len() == 6 && name.substr(0, 4) == "PIVOT" && name[5] >= "0" && name[5] <= "7")
          return BZ_R_PIVOT0 + 4 * (name[5] - "0");
        return -1;
      end
    endcase
  endfunction

  // register access, one master per block
  task automatic ce_write(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    u_ce_apb.write(addr, data, err);
    check(!err, $sformatf("estimator write 0x%03h = %08h: PSLVERR", addr, data));
  endtask

  task automatic ce_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    u_ce_apb.read(addr, data, err);
    check(!err, $sformatf("estimator read 0x%03h: PSLVERR", addr));
  endtask

  task automatic det_write(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    u_det_apb.write(addr, data, err);
    check(!err, $sformatf("detector write 0x%03h = %08h: PSLVERR", addr, data));
  endtask

  task automatic det_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    u_det_apb.read(addr, data, err);
    check(!err, $sformatf("detector read 0x%03h: PSLVERR", addr));
  endtask

  // firmware steps
  task automatic ce_push(input logic [31:0] size, input logic [31:0] root, input logic [31:0] win);
    logic [31:0] queue;
    ce_write(CE_R_DESC_SIZE, size);
    ce_write(CE_R_DESC_ROOT, root);
    ce_write(CE_R_DESC_WIN, win);
    ce_read(CE_R_QUEUE, queue);
    while (queue[16]) begin
      repeat (PollGap) @(posedge clk);
      ce_read(CE_R_QUEUE, queue);
    end
    ce_write(CE_R_DESC_PUSH, 32'h1);
    ce_pushes++;
  endtask

  // Waits for the estimator's next status entry, checks it against the
  // model, pops it and queues its noise_var for the detector. An erased slot
  // has no estimate, so it gets the last one.
  task automatic take_status();
    logic [31:0] value;
    ce_read(CE_R_STATUS, value);
    while (!value[CE_F_STAT_VALID_BIT]) begin
      check(value == 32'h0, $sformatf("STATUS reads %08h while empty", value));
      repeat (PollGap) @(posedge clk);
      ce_read(CE_R_STATUS, value);
    end
    u_link_sb.status_entry(value);
    ce_write(CE_R_STATUS_POP, 32'h1);
    if (value[CE_F_STAT_ERASED_BIT]) begin
      erased_slots++;
      $display(
          "[fw] case %s: tag %0d erased by the estimator, the detector gets the previous noise_var %04h",
          case_name, value[CE_F_STAT_TAG_LSB+:4], noise_held);
    end else begin
      noise_held = value[15:0];
    end
    noise_queue.push_back(noise_held);
  endtask

  // The model's firmware gives the noise_var it expects to be pushed, so a
  // wrong rule for erased slots shows here and not only in the LLRs.
  task automatic det_push(input logic [31:0] size, input logic [31:0] iter, input logic [31:0] mods,
                          input logic [15:0] expected_noise);
    logic [31:0] queue;
    logic [15:0] noise;
    bit err;
    if (noise_queue.size() == 0)
      $fatal(1, "[tb] script line %0d: detector push %0d before its status entry",
             script_number[pc], det_pushes);
    noise = noise_queue.pop_front();
    check(noise == expected_noise, $sformatf(
          "detector descriptor %0d gets noise_var %04h, the model's firmware pushes %04h",
          det_pushes, noise, expected_noise));
    det_write(BZ_R_DESC_SIZE, size);
    det_write(BZ_R_DESC_ITER, iter);
    det_write(BZ_R_DESC_MOD, mods);
    det_write(BZ_R_DESC_NOISE, {16'h0, noise});
    det_read(BZ_R_QUEUE, queue);
    while (queue[16]) begin
      repeat (PollGap) @(posedge clk);
      det_read(BZ_R_QUEUE, queue);
    end
    u_det_apb.write(BZ_R_DESC_PUSH, 32'h1, err);
    check(!err, $sformatf("detector push %0d (%08h %08h %08h %04h) refused", det_pushes, size, iter,
                          mods, noise));
    det_pushes++;
  endtask

  task automatic do_check(input string block, input string name, input logic [31:0] expected);
    int address;
    logic [31:0] value;
    if (block == "ce") begin
      address = ce_address(name);
      if (address < 0) $fatal(1, "[tb] unknown estimator register %s", name);
      ce_read(address[11:0], value);
    end else if (block == "det") begin
      address = det_address(name);
      if (address < 0) $fatal(1, "[tb] unknown detector register %s", name);
      det_read(address[11:0], value);
    end else begin
      $fatal(1, "[tb] unknown block %s", block);
    end
    check(value == expected, $sformatf("%s %s reads %08h, expected %08h", block, name, value,
                                       expected));
    checks++;
  endtask

  task automatic do_drain();
    while (!u_llr_sb.complete() || !u_link_sb.complete()) @(posedge clk);
  endtask

  function automatic void need(input string words[$], input int count);
    if (words.size() != count)
      $fatal(1, "[tb] script line %0d: %s", script_number[pc], script_line[pc]);
  endfunction

  task automatic run_script();
    string words[$];
    while (pc < script_line.size()) begin
      split_line(script_line[pc], words);
      case (words[0])
        "ce_push": begin
          need(words, 4);
          ce_push(words[1].atohex(), words[2].atohex(), words[3].atohex());
        end
        "pkt": begin
          need(words, 4);
          u_pil.start(8'(words[1].atohex()), words[2].atoi(), words[3].atoi());
          u_pil.wait_done();
        end
        "status": take_status();
        "det_push": begin
          need(words, 5);
          det_push(words[1].atohex(), words[2].atohex(), words[3].atohex(), 16'(words[4].atohex()));
        end
        "drain": do_drain();
        "gap": repeat (words[1].atoi()) @(posedge clk);
        "check": begin
          need(words, 4);
          do_check(words[1], words[2], words[3].atohex());
        end
        default: $fatal(1, "[tb] unknown command in script line %0d: %s", script_number[pc],
                        script_line[pc]);
      endcase
      pc++;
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

    // From a random start the blocks take their reset values only just after
    // edge A, the second edge that samples rst_n low, so the assertions wait
    // until that edge has passed.
    $assertoff(0, u_ce);
    $assertoff(0, u_det);
    #0.1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1 $asserton(0, u_ce);
    $asserton(0, u_det);

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "[tb] +case_dir= is required");
    if (!$value$plusargs("case=%s", case_name)) case_name = case_dir;
    if (!$value$plusargs("sink=%s", sink_mode)) sink_mode = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("ant_gap=%d", ant_gap_pct));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    void'($value$plusargs("idle_limit=%d", idle_limit));
    if (sink_mode == "ready") ready_pct = 100;

    load_script({case_dir, "/script.txt"});
    u_pil.load({case_dir, "/pilots.txt"});
    u_link_sb.case_name = case_name;
    u_link_sb.load_channel({case_dir, "/chn.txt"});
    u_link_sb.load_status({case_dir, "/status.txt"});
    u_ant.load({case_dir, "/ant.txt"});
    u_llr_sb.load({case_dir, "/llr.txt"}, case_name);
    u_ant.configure(ant_gap_pct, 0, seed * 7 + 1);
    u_sink.configure(sink_mode, ready_pct, 2000, 700, seed * 7 + 3);
    $display(
        "[tb] case %s: %0d script lines, %0d pilot beats, %0d channel beats, %0d antenna beats, %0d LLR beats, seed %0d, sink %s",
        case_name, script_line.size(), u_pil.beat_data.size(), u_link_sb.chn_expected_total(),
        u_ant.beat_data.size(), u_llr_sb.expected_beats(), seed, sink_mode);
    if (cycle_limit <= 0) check(0, "no cycle limit in meta.json");

    // The antenna source runs on its own. The detector holds each slot's
    // blocks back until the slot's channel is loaded.
    u_ant.enable = 1;
    repeat (10) @(posedge clk);
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    cycle = 0;
    idle_cycles = 0;

    // Both blocks answer on their own bus
    ce_read(CE_R_ID, value);
    check(value == CE_ID_VALUE, $sformatf("estimator ID reads %08h", value));
    det_read(BZ_R_ID, value);
    check(value == BZ_ID_VALUE, $sformatf("detector ID reads %08h", value));

    fork : main_run
      run_script();
      watchdog();
    join_any
    disable main_run;

    if (case_done) begin
      repeat (DrainSettle) @(posedge clk);
      check(u_ant.done(), $sformatf("%0d of %0d antenna beats taken", u_ant.sent,
                                    u_ant.beat_data.size()));
    end else begin
      $display("[tb] case %s: stopped at script line %0d of %0d", case_name,
               pc < script_number.size() ? script_number[pc] : -1, script_line.size());
    end
    u_link_sb.final_check();
    u_llr_sb.final_check();

    $display(
        "[tb] case %s: %0d cycles, %0d + %0d pushes, %0d erased slots, %0d pilot beats, %0d channel beats, %0d status entries, %0d LLR beats, %0d checks",
        case_name, cycle, ce_pushes, det_pushes, erased_slots, u_pil.beats_sent, u_link_sb.chn_seen,
        u_link_sb.stat_seen, u_llr_sb.received, checks);
    errors += u_link_sb.errors + u_llr_sb.errors + u_ce.u_ce_top_chk.failures +
        u_det.u_top_chk.failures;
    if (errors == 0) $display("[tb] case %s: PASSED", case_name);
    else $display("[tb] case %s: FAILED, %0d errors", case_name, errors);
    $finish;
  end

endmodule
