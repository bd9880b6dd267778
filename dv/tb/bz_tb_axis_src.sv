// AXI4-Stream source that replays a case file
`timescale 1ns / 1ps

module bz_tb_axis_src #(
    parameter integer DATA_W = 256,
    parameter integer USER_W = 8,
    parameter string  NAME   = "src"
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              tvalid,
    input  logic              tready,
    output logic [DATA_W-1:0] tdata,
    output logic [USER_W-1:0] tuser,
    output logic              tlast
);

  // beats of the case
  logic [DATA_W-1:0] beat_data        [$];
  logic [USER_W-1:0] beat_user        [$];
  logic              beat_last        [$];
  int                beat_cycle       [$];

  // settings
  bit                enable = 0;
  int                gap_pct = 0;
  int                period = 0;
  bit                burst = 0;
  int                packet_period    [$];
  int                packet_lead      [$];
  int                rng = 1;

  // progress
  int                index = 0;
  int                sent = 0;
  int                cycle = 0;
  int                start_cycle = -1;
  int                gap_left = 0;
  bit                in_reset = 1;

  // Schedule measurement, in spread mode only. With `measure` set, a line is
  // printed at the last beat of every packet.
  bit                measure = 0;
  int                due_count = 0;
  int                packet_count = 0;
  int                packet_lag = 0;
  int                packet_backlog = 0;
  int                lag_max = 0;
  int                lag_max_packet = 0;
  int                backlog_max = 0;
  int                backlog_max_packet = 0;
  int                held = 0;

  function automatic bit done();
    return index >= beat_data.size();
  endfunction

  function automatic bit mid_packet();
    return index > 0 && index < beat_data.size() && !beat_last[index-1];
  endfunction

  // One beat a line, "L U DATA" in hex
  task automatic load(input string path);
    int fd;
    int count;
    logic [DATA_W-1:0] data;
    logic [USER_W-1:0] user;
    logic last;
    beat_data.delete();
    beat_user.delete();
    beat_last.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[%s] cannot open %s", NAME, path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h %h\n", last, user, data);
      if (count == 3) begin
        beat_data.push_back(data);
        beat_user.push_back(user);
        beat_last.push_back(last);
      end else if (count > 0) begin
        $fatal(1, "[%s] malformed line %0d in %s", NAME, beat_data.size() + 1, path);
      end else begin
        break;
      end
    end
    $fclose(fd);
    plan();
  endtask

  // Spread mode: beat i of packet p is due at start(p) + i*period(p)/length(p),
  // start(p) being the sum of the earlier periods and leads and its own lead.
  // With `burst` set, beat i is due at start(p) + i instead: one beat a cycle
  // from the packet's start, the packets still one period apart.
  task automatic plan();
    int packet_start;
    int packet_index;
    int length;
    int due_cycle;
    int this_period;
    beat_cycle.delete();
    packet_start = 0;
    packet_index = 0;
    due_cycle = 0;
    for (int i = 0; i < beat_data.size(); i++) begin
      beat_cycle.push_back(0);
      if (beat_last[i] || i == beat_data.size() - 1) begin
        length = i - packet_start + 1;
        if (packet_index < packet_lead.size()) due_cycle += packet_lead[packet_index];
        this_period = packet_index < packet_period.size() ? packet_period[packet_index] : period;
        for (int j = packet_start; j <= i; j++)
        beat_cycle[j] = due_cycle + (burst ? j - packet_start : ((j - packet_start) * this_period) / length);
        due_cycle += this_period;
        packet_start = i + 1;
        packet_index++;
      end
    end
  endtask

  function automatic bit spread();
    return period > 0 || packet_period.size() > 0;
  endfunction

  task automatic configure(input int gap, input int spread_period, input int seed);
    gap_pct = gap;
    period = spread_period;
    rng = seed;
    plan();
  endtask

  // Per-packet periods, in packet order
  task automatic set_periods(input int periods[$]);
    packet_period = periods;
    plan();
  endtask

  // Idle cycles before each packet, in packet order
  task automatic set_leads(input int leads[$]);
    packet_lead = leads;
    plan();
  endtask

  task automatic restart();
    index = 0;
    sent = 0;
    cycle = 0;
    start_cycle = -1;
    gap_left = 0;
    due_count = 0;
    packet_count = 0;
    packet_lag = 0;
    packet_backlog = 0;
    lag_max = 0;
    lag_max_packet = 0;
    backlog_max = 0;
    backlog_max_packet = 0;
    held = 0;
  endtask

  // A beat taken at this edge was due at the edge start_cycle + beat_cycle and
  // could be taken one edge after that at the earliest; its lag is how many
  // edges later it was taken.
  task automatic note_taken();
    int lag;
    lag = cycle - 1 - start_cycle - beat_cycle[index];
    if (lag > packet_lag) packet_lag = lag;
    if (lag > lag_max) begin
      lag_max = lag;
      lag_max_packet = packet_count;
    end
    if (beat_last[index]) begin
      if (measure)
        $display("[meas] %s packet %0d user %0h period %0d: late by up to %0d cycles, up to %0d due beats waiting, held %0d cycles so far",
                 NAME, packet_count, beat_user[index],
                 packet_count < packet_period.size() ? packet_period[packet_count] : period,
                 packet_lag, packet_backlog, held);
      packet_count++;
      packet_lag = 0;
      packet_backlog = 0;
    end
  endtask

  // Beats due by this edge and not yet taken
  task automatic note_backlog();
    while (due_count < beat_data.size() && cycle - start_cycle >= beat_cycle[due_count])
    due_count++;
    if (due_count - index > packet_backlog) packet_backlog = due_count - index;
    if (due_count - index > backlog_max) begin
      backlog_max = due_count - index;
      backlog_max_packet = packet_count;
    end
  endtask

  task automatic report_schedule(input string case_name);
    $display("[meas] case %s: %s stream %0d packets, late by up to %0d cycles (packet %0d), up to %0d due beats waiting (packet %0d), held %0d cycles",
             case_name, NAME, packet_count, lag_max, lag_max_packet, backlog_max,
             backlog_max_packet, held);
  endtask

  function automatic bit due();
    if (spread()) return start_cycle < 0 || cycle - start_cycle >= beat_cycle[index];
    return gap_left == 0;
  endfunction

  task automatic present();
    tvalid <= 1'b1;
    tdata  <= beat_data[index];
    tuser  <= beat_user[index];
    tlast  <= beat_last[index];
  endtask

  task automatic idle();
    tvalid <= 1'b0;
    tdata  <= 'x;
    tuser  <= 'x;
    tlast  <= 1'bx;
  endtask

  initial idle();

  // The first beat after a reset is offered as soon as rst_n rises, to test a
  // transfer offered in the first cycle out of reset. We release rst_n between
  // clock edges, so the release never meets a clock edge here.
  always @(posedge clk or negedge rst_n or posedge rst_n) begin
    if (!rst_n) begin
      in_reset = 1;
      idle();
    end else if (in_reset) begin
      in_reset = 0;
      if (enable && !done() && due()) present();
    end else begin
      cycle++;
      if (gap_left > 0) gap_left--;

      if (tvalid && !tready && start_cycle >= 0) held++;
      if (tvalid && tready) begin
        if (start_cycle < 0) start_cycle = cycle - 1;
        if (spread()) note_taken();
        index++;
        sent++;
        if (!spread() && gap_pct > 0 && $unsigned($random(rng)) % 100 < gap_pct) begin
          gap_left = 1 + $unsigned($random(rng)) % 8;
        end
      end

      if (spread() && start_cycle >= 0) note_backlog();

      if (tvalid && !tready) begin
        // hold the beat
      end else if (enable && !done() && due()) begin
        present();
      end else begin
        idle();
      end
    end
  end

endmodule
