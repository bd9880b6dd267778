// AXI4-Stream source of the precoder testbench, a queue of packets from a beat file
`timescale 1ns / 1ps

module bz_pc_tb_src #(
    parameter string Name = "src",
    parameter int UserWidth = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 tvalid,
    input  logic                 tready,
    output logic [      255:0]   tdata,
    output logic [UserWidth-1:0] tuser,
    output logic                 tlast
);

  localparam int ModePaced = 0;
  localparam int ModeBurst = 1;

  // beats of the case, file order
  logic [255:0] beat_data [$];
  logic         beat_last [$];

  // queued packets
  logic [UserWidth-1:0] queue_user  [$];
  int                   queue_count [$];
  int                   queue_cycles[$];

  // current packet
  bit                   active = 0;
  logic [UserWidth-1:0] packet_user;
  int                   packet_count = 0;
  int                   packet_cycles = 0;
  int                   packet_first = 0;
  int                   packet_sent = 0;
  int                   packet_age = 0;

  // pacing
  int                   mode = ModePaced;
  int                   burst_pct = 60;
  int                   burst_left = 0;
  bit                   burst_on = 1;
  int                   rng = 1;

  // progress
  int                   next_beat = 0;
  int                   beats_sent = 0;
  int                   packets_sent = 0;
  int                   packets_dropped = 0;
  int                   stall_cycles = 0;
  int                   first_stall_cycles = 0;

  // One beat a line, "TLAST DATA" in hex, lane 7 first
  task automatic load(input string path);
    int fd;
    int count;
    logic [255:0] data;
    logic last;
    beat_data.delete();
    beat_last.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[%s] cannot open %s", Name, path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h\n", last, data);
      if (count == 2) begin
        beat_data.push_back(data);
        beat_last.push_back(last);
      end else if (count > 0) begin
        $fatal(1, "[%s] malformed line %0d in %s", Name, beat_data.size() + 1, path);
      end else begin
        break;
      end
    end
    $fclose(fd);
  endtask

  task automatic configure(input string name, input int pct, input int seed);
    case (name)
      "paced": mode = ModePaced;
      "burst": mode = ModeBurst;
      default: $fatal(1, "[%s] unknown mode %s", Name, name);
    endcase
    burst_pct = pct;
    rng = seed;
  endtask

  // Beat i of a packet of COUNT beats is due CYCLES * i / COUNT cycles after
  // the packet's first beat moved, and the next packet starts CYCLES after
  // that. A stalled beat delays only itself. Counting from the first beat
  // keeps a block that waited (for its slot's beta) at the line rate instead
  // of sending its late beats in one burst.
  function automatic int due_cycle(input int beat);
    if (packet_cycles <= 0 || packet_count <= 0) return 0;
    return int'((longint'(packet_cycles) * longint'(beat)) / longint'(packet_count));
  endfunction

  // Bursts of valid cycles and gaps, each of 1 to 64 cycles
  function automatic bit burst_valid();
    if (mode != ModeBurst) return 1;
    if (burst_left == 0) begin
      burst_on   = $unsigned($random(rng)) % 100 < burst_pct;
      burst_left = 1 + $unsigned($random(rng)) % 64;
    end
    burst_left--;
    return burst_on;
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

  task automatic begin_packet();
    packet_user = queue_user.pop_front();
    packet_count = queue_count.pop_front();
    packet_cycles = queue_cycles.pop_front();
    if (packet_count <= 0 || next_beat + packet_count > beat_data.size())
      $fatal(
          1,
          "[%s] packet of %0d beats from beat %0d, the file has %0d",
          Name,
          packet_count,
          next_beat,
          beat_data.size()
      );
    packet_first = next_beat;
    packet_sent = 0;
    packet_age = 0;
    next_beat += packet_count;
    active = 1;
  endtask

  // Queues a packet of the next COUNT beats. With nothing in flight the first
  // beat is offered at once, also between clock edges, so a packet can start
  // in the first cycle out of reset.
  task automatic start(input logic [UserWidth-1:0] user, input int count, input int cycles);
    queue_user.push_back(user);
    queue_count.push_back(count);
    queue_cycles.push_back(cycles);
    if (!active && rst_n) begin
      begin_packet();
      if (burst_valid()) present();
    end
  endtask

  function automatic bit busy();
    return active || queue_count.size() > 0;
  endfunction

  task automatic wait_done();
    while (busy()) @(posedge clk);
  endtask

  // A reset drops the packet in flight and the queue. Their beats are still
  // consumed from the file, which the generator wrote in script order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (active) packets_dropped++;
      if (active) active = 0;
      while (queue_count.size() > 0) begin
        next_beat += queue_count.pop_front();
        void'(queue_user.pop_front());
        void'(queue_cycles.pop_front());
        packets_dropped++;
      end
      idle();
    end else begin
      if (active) begin
        if (packet_sent > 0) packet_age++;
        if (tvalid && !tready) begin
          stall_cycles++;
          if (packet_sent == 0) first_stall_cycles++;
        end
        if (tvalid && tready) begin
          packet_sent++;
          beats_sent++;
        end
        if (packet_sent == packet_count && packet_age >= packet_cycles) begin
          active = 0;
          packets_sent++;
        end
      end
      if (!active && queue_count.size() > 0) begin_packet();

      if (!active) idle();
      else if (tvalid && !tready) begin
        // hold the beat
      end else if (packet_sent < packet_count && packet_age >= due_cycle(packet_sent) &&
                   burst_valid())
        present();
      else idle();
    end
  end

endmodule
