// Input stream rules of bz_central_top that tie the streams to the descriptors

module bz_stream_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        s_ant_tvalid,
    input logic        s_ant_tready,
    input logic [ 7:0] s_ant_tuser,
    input logic        s_ant_tlast,
    input logic        s_chn_tvalid,
    input logic        s_chn_tready,
    input logic [ 3:0] s_chn_tuser,
    input logic        s_chn_tlast
);

  localparam logic [11:0] RegDescSize = 12'h010;
  localparam logic [11:0] RegDescIter = 12'h014;
  localparam logic [11:0] RegDescPush = 12'h020;
  localparam int          AntBufferBeats = 16;

  // The testbench sets the case name, so that a failure reads like its own
  // named checks and can be listed as a known failure.
  string case_name = "";
  int    failures = 0;
  int    failed[string];

  function automatic void fail(input string check, input string text);
    failures++;
    failed[check]++;
    if (failures <= 20) $error("[tb] case %s: %s check: %s", case_name, check, text);
  endfunction

  // internal reset and edge R, rebuilt from rst_n as in bz_top_chk
  logic rst_meta_q = 1'b0;
  logic rst_q = 1'b0;
  logic released;

  always_ff @(posedge clk) begin
    rst_meta_q <= rst_n;
    rst_q <= rst_meta_q;
  end

  always_ff @(posedge clk or negedge rst_q) begin
    if (!rst_q) released <= 1'b0;
    else released <= 1'b1;
  end

  // descriptors, by slot counted from the reset
  int          cycle;
  logic [31:0] size_q;
  logic [31:0] iter_q;
  int          pushes;
  int          slot_n      [int];
  int          slot_blocks [int];

  // channel stream: the loader's expected slot, the slot of the packet in
  // flight (-1 while discarding) and the cycle each slot was loaded or erased
  int          chn_expected;
  int          chn_slot;
  bit          chn_open;
  bit          chn_done;
  int          chn_beats;
  bit          chn_orderly;
  int          chn_resolved [int];

  // Antenna stream. The cursor is exact while every packet taken was the
  // expected block at its length. The in-order checks also stop at the first
  // out-of-order first beat offered, because the block may act on a beat
  // before it takes it.
  int          ant_slot;
  int          ant_block;
  bit          ant_open;
  bit          ant_in_order;
  int          ant_beats;
  bit          ant_known;
  bit          ant_orderly;
  int          ant_slot_end [int];
  int          ant_early;

  function automatic bit loaded(input int slot);
    return chn_resolved.exists(slot) && chn_resolved[slot] < cycle;
  endfunction

  function automatic int ahead(input logic [3:0] tag, input int slot);
    return int'(4'(tag - 4'(slot)));
  endfunction

  task automatic clear();
    cycle = 0;
    size_q = '0;
    iter_q = '0;
    pushes = 0;
    slot_n.delete();
    slot_blocks.delete();
    chn_expected = 0;
    chn_slot = -1;
    chn_open = 0;
    chn_done = 0;
    chn_beats = 0;
    chn_orderly = 1;
    chn_resolved.delete();
    ant_slot = 0;
    ant_block = 0;
    ant_open = 0;
    ant_in_order = 0;
    ant_beats = 0;
    ant_known = 1;
    ant_orderly = 1;
    ant_slot_end.delete();
    ant_early = 0;
  endtask

  initial clear();

  function automatic int slot_length(input int slot, input int beats_per_k);
    return slot_n.exists(slot) ? beats_per_k * slot_n[slot] : -1;
  endfunction

  // slots a channel packet ahead may erase, from the first cycle it is offered
  task automatic skip_channel(input int upto);
    for (int s = chn_expected; s < upto; s++) if (!chn_resolved.exists(s)) chn_resolved[s] = cycle;
  endtask

  // Each edge is checked on the state that earlier edges left, then applied.
  always @(posedge clk or negedge rst_q) begin
    if (!rst_q) begin
      clear();
    end else begin
      cycle++;

      // first beats offered out of order
      if (released && s_ant_tvalid && !ant_open && s_ant_tuser != {4'(ant_slot), 4'(ant_block)})
        ant_orderly = 0;
      if (released && s_chn_tvalid && !chn_open && s_chn_tuser != 4'(chn_expected)) begin
        chn_orderly = 0;
        if (ahead(s_chn_tuser, chn_expected) < 8)
          skip_channel(chn_expected + ahead(s_chn_tuser, chn_expected));
      end

      // antenna beats
      if (released && s_ant_tvalid && s_ant_tready) begin
        if (!ant_open) begin
          if (ant_known && ahead(s_ant_tuser[7:4], ant_slot) < 8 &&
              ant_slot + ahead(s_ant_tuser[7:4], ant_slot) >= pushes)
            fail("ant_descriptor", $sformatf(
                 "cycle %0d: antenna packet tag %0d blk %0d taken before its descriptor was pushed (%0d pushed)",
                 cycle, s_ant_tuser[7:4], s_ant_tuser[3:0], pushes));
          ant_in_order = ant_known && slot_blocks.exists(ant_slot) &&
              s_ant_tuser == {4'(ant_slot), 4'(ant_block)};
          if (!ant_in_order) ant_known = 0;
          if (ant_in_order && ant_orderly && !loaded(ant_slot) &&
              !(ant_block == 0 && ant_slot > 0 && loaded(ant_slot - 1)))
            fail("ant_first_beat", $sformatf(
                 "cycle %0d: antenna block tag %0d blk %0d taken before its slot's channel, or the cursor slot's before it, was loaded or erased",
                 cycle, s_ant_tuser[7:4], s_ant_tuser[3:0]));
          ant_open  = 1;
          ant_beats = 0;
        end
        ant_beats++;

        // beats waiting in the input buffer for their slot's channel
        if (ant_in_order && ant_orderly && !loaded(ant_slot)) begin
          ant_early++;
          if (ant_early > AntBufferBeats)
            fail("ant_first_beat", $sformatf(
                 "cycle %0d: %0d beats of slot tag %0d taken before its channel was loaded or erased, the buffer holds %0d",
                 cycle, ant_early, s_ant_tuser[7:4], AntBufferBeats));
        end
        if (ant_in_order && s_ant_tlast != (ant_beats == slot_length(ant_slot, 8))) begin
          ant_known = 0;
          ant_in_order = 0;
        end
        if (s_ant_tlast) begin
          ant_open = 0;
          if (ant_in_order) begin
            ant_block++;
            if (ant_block == slot_blocks[ant_slot]) begin
              ant_slot_end[ant_slot] = cycle;
              ant_slot++;
              ant_block = 0;
              ant_early = 0;
            end
          end
          ant_in_order = 0;
        end
      end
      if (!ant_known) ant_orderly = 0;

      // channel beats
      if (released && s_chn_tvalid && s_chn_tready) begin
        if (!chn_open) begin
          if (ahead(s_chn_tuser, chn_expected) < 8 &&
              chn_expected + ahead(s_chn_tuser, chn_expected) >= pushes)
            fail("chn_descriptor", $sformatf(
                 "cycle %0d: channel packet tag %0d taken before its descriptor was pushed (%0d pushed)",
                 cycle, s_chn_tuser, pushes));
          if (ahead(s_chn_tuser, chn_expected) < 8) begin
            chn_slot = chn_expected + ahead(s_chn_tuser, chn_expected);
            skip_channel(chn_slot);
            chn_expected = chn_slot + 1;
          end else begin
            chn_slot = -1;
          end

          // The plane of the slot two before is free once its last block has
          // passed the matched filter, which is after its last antenna beat.
          if (chn_orderly && ant_orderly && chn_slot >= 2 &&
              !(ant_slot_end.exists(chn_slot - 2) && ant_slot_end[chn_slot-2] < cycle))
            fail("chn_plane", $sformatf(
                 "cycle %0d: channel packet tag %0d taken before the last antenna block of slot tag %0d",
                 cycle, s_chn_tuser, 4'(chn_slot - 2)));
          chn_open  = 1;
          chn_done  = 0;
          chn_beats = 0;
        end
        chn_beats++;
        if (chn_slot >= 0 && !chn_done &&
            (s_chn_tlast || chn_beats == slot_length(chn_slot, 64))) begin
          chn_resolved[chn_slot] = cycle;
          chn_done = 1;
          if (!s_chn_tlast || chn_beats != slot_length(chn_slot, 64)) chn_orderly = 0;
        end
        if (chn_slot < 0) chn_orderly = 0;
        if (s_chn_tlast) chn_open = 0;
      end

      // descriptor pushes
      if (released && psel && penable && pready && pwrite) begin
        if (paddr == RegDescSize) size_q = pwdata;
        if (paddr == RegDescIter) iter_q = pwdata;
        if (paddr == RegDescPush && !pslverr) begin
          slot_n[pushes] = 64 << size_q[1:0];
          slot_blocks[pushes] = int'(iter_q[11:8]);
          pushes++;
        end
      end
    end
  end

endmodule

bind bz_central_top bz_stream_chk u_stream_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .s_ant_tvalid(s_ant_tvalid),
    .s_ant_tready(s_ant_tready),
    .s_ant_tuser (s_ant_tuser),
    .s_ant_tlast (s_ant_tlast),
    .s_chn_tvalid(s_chn_tvalid),
    .s_chn_tready(s_chn_tready),
    .s_chn_tuser (s_chn_tuser),
    .s_chn_tlast (s_chn_tlast)
);
