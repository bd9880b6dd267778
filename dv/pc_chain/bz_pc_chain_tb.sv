// Chained testbench of the estimator feeding the precoder
`timescale 1ns / 1ps

module bz_pc_chain_tb;

  `include "bz_ce_regs.vh"
  `include "bz_pc_regs.vh"

  localparam int PollGap = 8;
  localparam int AlphaPerNoise = 8;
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

  // channel estimates, estimator to precoder
  logic         chn_tvalid;
  logic         chn_tready;
  logic [255:0] chn_tdata;
  logic [  3:0] chn_tuser;
  logic         chn_tlast;

  // precoder APB, symbols and antennas
  logic         pc_psel;
  logic         pc_penable;
  logic         pc_pwrite;
  logic [ 11:0] pc_paddr;
  logic [ 31:0] pc_pwdata;
  logic [  3:0] pc_pstrb;
  logic [  2:0] pc_pprot;
  logic [ 31:0] pc_prdata;
  logic         pc_pready;
  logic         pc_pslverr;
  logic         pc_irq;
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

  bz_pc_top u_pc (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (pc_psel),
      .penable     (pc_penable),
      .pwrite      (pc_pwrite),
      .paddr       (pc_paddr),
      .pwdata      (pc_pwdata),
      .pstrb       (pc_pstrb),
      .pprot       (pc_pprot),
      .prdata      (pc_prdata),
      .pready      (pc_pready),
      .pslverr     (pc_pslverr),
      .irq         (pc_irq),
      .s_chn_tvalid(chn_tvalid),
      .s_chn_tready(chn_tready),
      .s_chn_tdata (chn_tdata),
      .s_chn_tuser (chn_tuser),
      .s_chn_tlast (chn_tlast),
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

  bz_tb_apb_master u_pc_apb (
      .clk    (clk),
      .psel   (pc_psel),
      .penable(pc_penable),
      .pwrite (pc_pwrite),
      .paddr  (pc_paddr),
      .pwdata (pc_pwdata),
      .pstrb  (pc_pstrb),
      .pprot  (pc_pprot),
      .prdata (pc_prdata),
      .pready (pc_pready),
      .pslverr(pc_pslverr)
  );

  bz_pc_tb_src #(
      .Name     ("pil"),
      .UserWidth(8)
  ) u_pil (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_pil_tvalid),
      .tready(s_pil_tready),
      .tdata (s_pil_tdata),
      .tuser (s_pil_tuser),
      .tlast (s_pil_tlast)
  );

  bz_pc_tb_src #(
      .Name     ("sym"),
      .UserWidth(8)
  ) u_sym (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_sym_tvalid),
      .tready(s_sym_tready),
      .tdata (s_sym_tdata),
      .tuser (s_sym_tuser),
      .tlast (s_sym_tlast)
  );

  // channel beats and the estimator's status entries against its model
  bz_ce_tb_sb u_link_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(chn_tvalid),
      .tready(chn_tready),
      .tdata (chn_tdata),
      .tuser (chn_tuser),
      .tlast (chn_tlast)
  );

  bz_pc_tb_ant_sink u_sink (
      .clk   (clk),
      .tvalid(m_ant_tvalid),
      .tready(m_ant_tready)
  );

  // antenna beats against the precoder's model run on the estimator model's output
  bz_pc_tb_sb u_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_ant_tvalid),
      .tready(m_ant_tready),
      .tdata (m_ant_tdata),
      .tuser (m_ant_tuser),
      .tlast (m_ant_tlast)
  );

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

  // run settings
  string case_dir;
  string case_name;
  string sink_mode;
  int    seed = 1;
  int    ready_pct = 70;
  int    cycle_limit = 0;
  int    idle_limit = 200000;

  // script
  string script_line  [$];
  int    script_number[$];
  int    pc = 0;

  // progress
  int    errors = 0;
  int    cycle = 0;
  int    idle_cycles = 0;
  int    checks = 0;
  int    ce_pushes = 0;
  int    pc_pushes = 0;
  int    erased_slots = 0;
  logic  [31:0] alpha_queue[$];
  bit    ce_busy = 0;
  bit    pc_busy = 0;
  bit    readers_stop = 0;
  bit    pc_reading = 0;
  bit    case_done = 0;

  task automatic check(input bit condition, input string text);
    if (!condition) begin
      errors++;
      $error("[tb] case %s: %s", case_name, text);
    end
  endtask

  always @(negedge clk) cycle++;

  // idle watchdog over all four streams
  always @(posedge clk) begin
    if ((s_pil_tvalid && s_pil_tready) || (chn_tvalid && chn_tready) ||
        (s_sym_tvalid && s_sym_tready) || (m_ant_tvalid && m_ant_tready))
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

  // One access at a time on each bus, between the script and its status reader
  task automatic ce_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err);
    while (ce_busy) @(posedge clk);
    ce_busy = 1;
    if (write) u_ce_apb.write(addr, wdata, err);
    else u_ce_apb.read(addr, rdata, err);
    ce_busy = 0;
  endtask

  task automatic pc_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err);
    while (pc_busy) @(posedge clk);
    pc_busy = 1;
    if (write) u_pc_apb.write(addr, wdata, err);
    else u_pc_apb.read(addr, rdata, err);
    pc_busy = 0;
  endtask

  task automatic ce_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    ce_access(1, addr, data, unused, err);
    check(!err, $sformatf("estimator write 0x%03h = %08h: PSLVERR", addr, data));
  endtask

  task automatic ce_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    ce_access(0, addr, 32'h0, data, err);
    check(!err, $sformatf("estimator read 0x%03h: PSLVERR", addr));
  endtask

  task automatic pc_write(input logic [11:0] addr, input logic [31:0] data,
                          input bit expect_error = 0);
    logic [31:0] unused;
    bit err;
    pc_access(1, addr, data, unused, err);
    check(err == expect_error, $sformatf(
          "precoder write 0x%03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_error
          ));
  endtask

  task automatic pc_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    pc_access(0, addr, 32'h0, data, err);
    check(!err, $sformatf("precoder read 0x%03h: PSLVERR", addr));
  endtask

  // firmware steps: pushes wait for room in their queue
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
  // model, pops it and queues the precoder's alpha for the slot. An erased
  // slot gets alpha 0, because the precoder erases it on the one-beat packet.
  task automatic take_ce_status();
    logic [31:0] value;
    logic [31:0] alpha;
    ce_read(CE_R_STATUS, value);
    while (!value[CE_F_STAT_VALID_BIT]) begin
      check(value == 32'h0, $sformatf("estimator STATUS reads %08h while empty", value));
      repeat (PollGap) @(posedge clk);
      ce_read(CE_R_STATUS, value);
    end
    u_link_sb.status_entry(value);
    ce_write(CE_R_STATUS_POP, 32'h1);
    if (value[CE_F_STAT_ERASED_BIT]) begin
      alpha = 32'h0;
      erased_slots++;
      $display("[fw] case %s: tag %0d erased by the estimator, the precoder gets alpha 0",
               case_name, value[CE_F_STAT_TAG_LSB+:4]);
    end else begin
      alpha = AlphaPerNoise * value[15:0];
    end
    alpha_queue.push_back(alpha);
  endtask

  // The model's firmware gives the alpha it expects to be pushed, so a wrong
  // rule shows here and not only in the antenna beats.
  task automatic pc_push(input logic [31:0] size, input logic [31:0] expected_alpha);
    logic [31:0] queue;
    logic [31:0] alpha;
    if (alpha_queue.size() == 0)
      $fatal(
          1,
          "[tb] script line %0d: precoder push %0d before its estimator status entry",
          script_number[pc],
          pc_pushes
      );
    alpha = alpha_queue.pop_front();
    check(alpha == expected_alpha, $sformatf(
          "precoder descriptor %0d gets alpha %06h, the model's firmware pushes %06h",
          pc_pushes,
          alpha,
          expected_alpha
          ));
    pc_write(PC_R_DESC_SIZE, size);
    pc_write(PC_R_DESC_ALPHA, alpha);
    pc_read(PC_R_QUEUE, queue);
    while (queue[PC_F_QUEUE_FULL_BIT]) begin
      repeat (PollGap) @(posedge clk);
      pc_read(PC_R_QUEUE, queue);
    end
    pc_write(PC_R_DESC_PUSH, 32'h1);
    pc_pushes++;
  endtask

  // Precoder status reader: pops every entry and checks it
  task automatic pc_reader();
    logic [31:0] value;
    logic [31:0] beta;
    forever begin
      repeat (PollGap) @(posedge clk);
      if (readers_stop) continue;
      pc_reading = 1;
      pc_read(PC_R_STATUS, value);
      if (value[PC_F_STAT_VALID_BIT]) begin
        pc_read(PC_R_STATUS_BETA, beta);
        u_sb.status_entry(value, beta);
        pc_write(PC_R_STATUS_POP, 32'h1);
      end else check(value == 32'h0, $sformatf("precoder STATUS reads %08h while empty", value));
      pc_reading = 0;
    end
  endtask

  task automatic do_check(input string block, input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] value;
    if (block == "ce") ce_read(addr, value);
    else if (block == "pc") pc_read(addr, value);
    else $fatal(1, "[tb] unknown block %s", block);
    check(value == expected, $sformatf(
          "%s 0x%03h reads %08h, expected %08h", block, addr, value, expected));
    checks++;
  endtask

  task automatic do_drain();
    while (u_pil.busy() || u_sym.busy() || !u_link_sb.complete() || !u_sb.complete())
      @(posedge clk);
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
        "pc_push": begin
          need(words, 3);
          pc_push(words[1].atohex(), words[2].atohex());
        end
        "ce_status": take_ce_status();
        "pc_write": begin
          need(words, 4);
          pc_write(12'(words[1].atohex()), words[2].atohex(), words[3].atoi() != 0);
        end
        "pil": begin
          need(words, 4);
          u_pil.start(8'(words[1].atohex()), words[2].atoi(), words[3].atoi());
        end
        "sym": begin
          need(words, 4);
          u_sym.start(8'(words[1].atohex()), words[2].atoi(), words[3].atoi());
        end
        "drain": do_drain();
        "gap": repeat (words[1].atoi()) @(posedge clk);
        "check": begin
          need(words, 4);
          do_check(words[1], 12'(words[2].atohex()), words[3].atohex());
        end
        default:
        $fatal(
            1, "[tb] unknown command in script line %0d: %s", script_number[pc], script_line[pc]
        );
      endcase
      pc++;
    end

    // the reader finishes its access before the run ends
    readers_stop = 1;
    while (pc_reading) @(posedge clk);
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
    $assertoff(0, u_pc);
    #0.1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1 $asserton(0, u_ce);
    $asserton(0, u_pc);

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "[tb] +case_dir= is required");
    if (!$value$plusargs("case=%s", case_name)) case_name = case_dir;
    if (!$value$plusargs("sink=%s", sink_mode)) sink_mode = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    void'($value$plusargs("idle_limit=%d", idle_limit));
    if (sink_mode == "ready") ready_pct = 100;

    load_script({case_dir, "/script.txt"});
    u_pil.load({case_dir, "/pilots.txt"});
    u_sym.load({case_dir, "/sym.txt"});
    u_link_sb.case_name = case_name;
    u_link_sb.load_channel({case_dir, "/link.txt"});
    u_link_sb.load_status({case_dir, "/ce_status.txt"});
    u_sb.case_name = case_name;
    u_sb.load_antennas({case_dir, "/ant.txt"});
    u_sb.load_status({case_dir, "/status.txt"});
    u_sb.load_power({case_dir, "/power.txt"});
    u_sink.configure(sink_mode, ready_pct, seed * 7 + 3);
    $display(
        "[tb] case %s: %0d script lines, %0d pilot beats, %0d channel beats, %0d symbol beats, %0d antenna beats, seed %0d, sink %s",
        case_name, script_line.size(), u_pil.beat_data.size(), u_link_sb.chn_expected_total(),
        u_sym.beat_data.size(), u_sb.ant_expected_total(), seed, sink_mode);
    if (cycle_limit <= 0) check(0, "no cycle limit in meta.json");
    check(u_sb.ant_expected_total() > 0, "the case expects no antenna beat, so it checks nothing");
    check(u_sb.power_known || u_sb.loaded_expected() == 0,
          "no power figures from the model, so the beta bound cannot be checked");

    repeat (10) @(posedge clk);
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    cycle = 0;
    idle_cycles = 0;

    // Both blocks answer on their own bus
    ce_read(CE_R_ID, value);
    check(value == CE_ID_VALUE, $sformatf("estimator ID reads %08h", value));
    pc_read(PC_R_ID, value);
    check(value == PC_ID_VALUE, $sformatf("precoder ID reads %08h", value));

    fork : main_run
      pc_reader();
      run_script();
      watchdog();
    join_any
    disable main_run;

    if (case_done) begin
      repeat (DrainSettle) @(posedge clk);
      ce_read(CE_R_STATUS, value);
      check(value == 32'h0, $sformatf("estimator STATUS reads %08h after the drain", value));
      pc_read(PC_R_STATUS, value);
      check(value == 32'h0, $sformatf("precoder STATUS reads %08h after the drain", value));
    end else begin
      $display("[tb] case %s: stopped at script line %0d of %0d", case_name,
               pc < script_number.size() ? script_number[pc] : -1, script_line.size());
    end
    check(alpha_queue.size() == 0, $sformatf(
          "%0d alphas computed but never pushed", alpha_queue.size()));
    u_link_sb.final_check();
    u_sb.final_check();

    $display(
        "[tb] case %s: %0d cycles, %0d + %0d pushes, %0d erased slots, %0d pilot beats, %0d channel beats, %0d symbol beats, %0d antenna beats, %0d + %0d status entries, %0d bound checks, %0d checks",
        case_name, cycle, ce_pushes, pc_pushes, erased_slots, u_pil.beats_sent, u_link_sb.chn_seen,
        u_sym.beats_sent, u_sb.ant_seen, u_link_sb.stat_seen, u_sb.stat_seen, u_sb.bound_checks,
        checks);
    errors += u_link_sb.errors + u_sb.errors + u_ce.u_ce_top_chk.failures +
        u_pc.u_pc_top_chk.failures;
    if (errors == 0) $display("[tb] case %s: PASSED", case_name);
    else $display("[tb] case %s: FAILED, %0d errors", case_name, errors);
    $finish;
  end

endmodule
