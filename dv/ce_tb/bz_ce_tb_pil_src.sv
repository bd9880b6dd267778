// Pilot stream source, one packet per call, beats paced over a span of cycles
`timescale 1ns / 1ps

module bz_ce_tb_pil_src (
    input  logic         clk,
    input  logic         rst_n,
    output logic         tvalid,
    input  logic         tready,
    output logic [255:0] tdata,
    output logic [  7:0] tuser,
    output logic         tlast
);

  // beats of the case, file order
  logic [255:0] beat_data           [$];
  logic         beat_last           [$];

  // current packet
  bit           active = 0;
  logic [  7:0] packet_user;
  int           packet_count = 0;
  int           packet_cycles = 0;
  int           packet_first = 0;
  int           packet_sent = 0;
  int           packet_age = 0;

  // progress over the case
  int           next_beat = 0;
  int           beats_sent = 0;
  int           packets_sent = 0;
  int           packets_aborted = 0;
  int           stall_cycles = 0;

  // One beat a line, "TLAST DATA" in hex, lane 7 first
  task automatic load(input string path);
    int fd;
    int count;
    logic [255:0] data;
    logic last;
    beat_data.delete();
    beat_last.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[pil] cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h\n", last, data);
      if (count == 2) begin
        beat_data.push_back(data);
        beat_last.push_back(last);
      end else if (count > 0) begin
        $fatal(1, "[pil] malformed line %0d in %s", beat_data.size() + 1, path);
      end else begin
        break;
      end
    end
    $fclose(fd);
  endtask

  // Beat i of a packet of COUNT beats is due CYCLES * i / COUNT cycles after
  // the packet starts. A stalled beat delays only itself.
  function automatic int due_cycle(input int beat);
    if (packet_cycles <= 0 || packet_count <= 0) return 0;
    return int'((longint'(packet_cycles) * longint'(beat)) / longint'(packet_count));
  endfunction

  task automatic present();
    tvalid <= 1'b1;
    tdata  <= beat_data[packet_first+packet_sent];
    tuser  <= packet_user;
    tlast  <= beat_last[packet_first+packet_sent];
  endtask

  task automatic idle();
    tvalid <= 1'b0;
    tdata  <= 'x;
    tuser  <= 'x;
    tlast  <= 1'bx;
  endtask

  initial idle();

  // Takes the next COUNT beats of the file. The first beat is offered at once,
  // also between clock edges, so a packet can start in the first cycle out of
  // reset.
  task automatic start(input logic [7:0] user, input int count, input int cycles);
    if (active) $fatal(1, "[pil] packet started while another is in flight");
    if (count <= 0 || next_beat + count > beat_data.size())
      $fatal(
          1,
          "[pil] packet of %0d beats from beat %0d, the file has %0d",
          count,
          next_beat,
          beat_data.size()
      );
    packet_user = user;
    packet_count = count;
    packet_cycles = cycles;
    packet_first = next_beat;
    packet_sent = 0;
    packet_age = 0;
    next_beat += count;
    active = 1;
    present();
  endtask

  task automatic wait_done();
    while (active) @(posedge clk);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (active) packets_aborted++;
      active = 0;
      idle();
    end else if (active) begin
      packet_age++;
      if (tvalid && !tready) stall_cycles++;

      if (tvalid && tready) begin
        packet_sent++;
        beats_sent++;
      end

      if (packet_sent == packet_count) begin
        active = 0;
        packets_sent++;
        idle();
      end else if (tvalid && !tready) begin
        // hold the beat
      end else if (packet_age >= due_cycle(packet_sent)) begin
        present();
      end else begin
        idle();
      end
    end
  end

endmodule
