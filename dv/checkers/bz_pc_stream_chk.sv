// Input stream rules of bz_pc_top that tie the streams to the descriptors and to each other

module bz_pc_stream_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        s_chn_tvalid,
    input logic        s_chn_tready,
    input logic [ 3:0] s_chn_tuser,
    input logic        s_chn_tlast,
    input logic        s_sym_tvalid,
    input logic        s_sym_tready,
    input logic [ 7:0] s_sym_tuser,
    input logic        s_sym_tlast,
    input logic        m_ant_tvalid,
    input logic        m_ant_tready,
    input logic [ 8:0] m_ant_tuser,
    input logic        m_ant_tlast
);

  localparam logic [11:0] RegDescSize = 12'h010;
  localparam logic [11:0] RegDescPush = 12'h020;

  string case_name = "";
  int    failures = 0;
  int    failed[string];

  function automatic void fail(input string check, input string text);
    failures++;
    failed[check]++;
    if (failures <= 20) $error("[tb] case %s: %s check: %s", case_name, check, text);
  endfunction

  // internal reset and edge R, rebuilt from rst_n as in bz_pc_top_chk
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
  int          pushes;
  int          slot_n      [int];
  int          slot_blocks [int];
  int          tag_n       [16];

  // Channel stream. The loader's expected slot follows the tag rules exactly,
  // because only the channel stream moves it. chn_discard is set once a
  // discarded beat has moved.
  int          chn_expected;
  int          chn_slot;
  bit          chn_open;
  int          chn_beats;
  bit          chn_discard;
  bit          chn_orderly;
  int          chn_end     [int];

  // Symbol and antenna streams, followed while every packet is the expected
  // block at its length and no other first beat has been offered. Beats
  // past N of a symbol packet are discarded whatever its tag, with N of the
  // latest slot pushed with that tag.
  int          sym_slot;
  int          sym_block;
  bit          sym_open;
  bit          sym_in_order;
  int          sym_beats;
  int          sym_n;
  bit          sym_discard;
  bit          sym_orderly;
  int          ant_slot;
  int          ant_block;
  bit          ant_open;
  bit          ant_in_order;
  int          ant_beats;
  bit          ant_orderly;
  int          ant_slot_end [int];

  function automatic int ahead(input logic [3:0] tag, input int slot);
    return int'(4'(tag - 4'(slot)));
  endfunction

  function automatic int slot_length(input int slot, input int beats_per_k);
    return slot_n.exists(slot) ? beats_per_k * slot_n[slot] : -1;
  endfunction

  task automatic clear();
    cycle = 0;
    size_q = '0;
    pushes = 0;
    slot_n.delete();
    slot_blocks.delete();
    foreach (tag_n[t]) tag_n[t] = 0;
    chn_expected = 0;
    chn_slot = -1;
    chn_open = 0;
    chn_beats = 0;
    chn_discard = 0;
    chn_orderly = 1;
    chn_end.delete();
    sym_slot = 0;
    sym_block = 0;
    sym_open = 0;
    sym_in_order = 0;
    sym_beats = 0;
    sym_n = 0;
    sym_discard = 0;
    sym_orderly = 1;
    ant_slot = 0;
    ant_block = 0;
    ant_open = 0;
    ant_in_order = 0;
    ant_beats = 0;
    ant_orderly = 1;
    ant_slot_end.delete();
  endtask

  initial clear();

  // next block of a slot, in slot order
  task automatic next_block(ref int slot, ref int block);
    block++;
    if (block == slot_blocks[slot]) begin
      slot++;
      block = 0;
    end
  endtask

  always @(posedge clk or negedge rst_q) begin
    if (!rst_q) begin
      clear();
    end else begin
      cycle++;

      // first beats offered out of order
      if (released && s_chn_tvalid && !chn_open && s_chn_tuser != 4'(chn_expected))
        chn_orderly = 0;
      if (released && s_sym_tvalid && !sym_open && s_sym_tuser != {4'(sym_slot), 4'(sym_block)})
        sym_orderly = 0;

      // A discarded packet moves at one beat per cycle once it has begun to.
      if (released && chn_discard && s_chn_tvalid && !s_chn_tready)
        fail("chn_discard", $sformatf(
             "cycle %0d: discarded channel beat of tag %0d held", cycle, s_chn_tuser));
      if (released && sym_discard && s_sym_tvalid && !s_sym_tready)
        fail("sym_discard", $sformatf(
             "cycle %0d: discarded symbol beat of tag %0d blk %0d held", cycle, s_sym_tuser[7:4],
             s_sym_tuser[3:0]));

      // antenna packets
      if (released && m_ant_tvalid && m_ant_tready) begin
        if (!ant_open) begin
          ant_in_order = ant_orderly && slot_blocks.exists(ant_slot) &&
              m_ant_tuser == {1'b0, 4'(ant_slot), 4'(ant_block)};
          ant_open  = 1;
          ant_beats = 0;
        end
        ant_beats++;
        if (!ant_in_order || m_ant_tuser[8] ||
            m_ant_tlast != (ant_beats == slot_length(ant_slot, 8)))
          ant_orderly = 0;
        if (m_ant_tlast) begin
          ant_open = 0;
          if (ant_orderly) begin
            if (ant_block + 1 == slot_blocks[ant_slot]) ant_slot_end[ant_slot] = cycle;
            next_block(ant_slot, ant_block);
          end
        end
      end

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
            chn_expected = chn_slot + 1;
          end else begin
            chn_slot = -1;
            chn_orderly = 0;
          end

          // Two slots own the two plane pairs. The slot two before frees its
          // pair once its last block has left m_ant.
          if (chn_orderly && sym_orderly && ant_orderly && chn_slot >= 2 &&
              !(ant_slot_end.exists(chn_slot - 2) && ant_slot_end[chn_slot-2] < cycle))
            fail("chn_pair", $sformatf(
                 "cycle %0d: channel packet tag %0d taken before the last antenna packet of slot tag %0d",
                 cycle, s_chn_tuser, 4'(chn_slot - 2)));
          chn_open  = 1;
          chn_beats = 0;
        end
        chn_beats++;
        if (chn_slot >= 0 && chn_beats <= slot_length(chn_slot, 64) &&
            s_chn_tlast != (chn_beats == slot_length(chn_slot, 64)))
          chn_orderly = 0;
        if (chn_slot >= 0 && !slot_n.exists(chn_slot)) chn_orderly = 0;
        if (chn_slot >= 0 && s_chn_tlast && chn_beats == slot_length(chn_slot, 64))
          chn_end[chn_slot] = cycle;
        if (chn_slot < 0 || (chn_beats > slot_length(chn_slot, 64) && slot_n.exists(chn_slot)))
          chn_discard = 1;
        if (s_chn_tlast) begin
          chn_open = 0;
          chn_discard = 0;
        end
      end

      // symbol beats
      if (released && s_sym_tvalid && s_sym_tready) begin
        if (!sym_open) begin
          sym_in_order = sym_orderly && slot_blocks.exists(sym_slot) &&
              s_sym_tuser == {4'(sym_slot), 4'(sym_block)};
          sym_open  = 1;
          sym_beats = 0;
          sym_n     = tag_n[s_sym_tuser[7:4]];
        end

        // Past its first beat a block waits for its slot's beta step, which
        // starts after the slot's last channel beat.
        if (sym_in_order && chn_orderly && sym_beats > 0 &&
            !(chn_end.exists(sym_slot) && chn_end[sym_slot] < cycle))
          fail("sym_beta", $sformatf(
               "cycle %0d: symbol beat %0d of tag %0d blk %0d taken before its slot's last channel beat",
               cycle, sym_beats, s_sym_tuser[7:4], s_sym_tuser[3:0]));
        sym_beats++;
        if (!sym_in_order || s_sym_tlast != (sym_beats == slot_length(sym_slot, 1)))
          sym_orderly = 0;
        if (sym_n > 0 && sym_beats > sym_n) sym_discard = 1;
        if (s_sym_tlast) begin
          sym_open = 0;
          sym_discard = 0;
          if (sym_orderly) next_block(sym_slot, sym_block);
          sym_in_order = 0;
        end
      end

      // descriptor pushes
      if (released && psel && penable && pready && pwrite) begin
        if (paddr == RegDescSize) size_q = pwdata;
        if (paddr == RegDescPush && !pslverr) begin
          slot_n[pushes] = 64 << size_q[1:0];
          tag_n[pushes%16] = 64 << size_q[1:0];
          slot_blocks[pushes] = int'(size_q[11:8]);
          pushes++;
        end
      end
    end
  end

endmodule

bind bz_pc_top bz_pc_stream_chk u_pc_stream_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .s_chn_tvalid(s_chn_tvalid),
    .s_chn_tready(s_chn_tready),
    .s_chn_tuser (s_chn_tuser),
    .s_chn_tlast (s_chn_tlast),
    .s_sym_tvalid(s_sym_tvalid),
    .s_sym_tready(s_sym_tready),
    .s_sym_tuser (s_sym_tuser),
    .s_sym_tlast (s_sym_tlast),
    .m_ant_tvalid(m_ant_tvalid),
    .m_ant_tready(m_ant_tready),
    .m_ant_tuser (m_ant_tuser),
    .m_ant_tlast (m_ant_tlast)
);
