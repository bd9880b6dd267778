// Channel loader of the precoder. The framer checks each packet's tag against
// the slot it expects and loads it, discards it or first erases the slots it
// skipped, and gives every slot a token stream to the inverse and a record to
// the symbols unit. The stream's inputs go straight into registers: a beat
// taken at the port is worked on a cycle later, and a first beat left waiting
// is looked at from the same registers before the registered decision takes
// or discards it. The descriptor queue is popped a cycle after the take, so
// the stream's ready and the queue's pop come from registers.
// Eight beats of a loaded slot make one row, which is
// written into the H plane of the slot's pair and handed to the Gram engine
// one antenna a cycle, and every 64 beats the regularized Gram word of one
// subcarrier follows its token to the inverse.
module bz_pc_load (
    clk,
    rst_n,
    s_chn_tvalid,
    s_chn_tready,
    s_chn_tdata,
    s_chn_tuser,
    s_chn_tlast,
    ctl_desc_valid,
    ctl_desc,
    ld_desc_take,
    ld_c_valid,
    inv_c_ready,
    ld_c_word,
    ld_c_mask,
    ld_c_tok,
    pow_h_req,
    pow_h_pair,
    pow_h_addr,
    ld_h_gnt,
    ld_h_pow_rdata,
    ant_h_req,
    ant_h_pair,
    ant_h_addr,
    ld_h_ant_rdata,
    pow_prep_done,
    ant_use_done,
    ld_alloc,
    ld_slot_valid,
    sym_slot_ready,
    ld_slot,
    ld_chn_err
);

  `include "bz_pc_defs.vh"

  localparam integer LD_BEAT_W = 14;
  localparam integer LD_K_W = 8;
  localparam integer LD_ACC_W = 31;
  localparam integer LD_DIAG_BUS_W = PC_NUSR * LD_ACC_W;
  localparam integer LD_OFF_BUS_W = 2 * PC_NOFF * LD_ACC_W;
  localparam integer LD_TOKQ_W = PC_TOK_W + PC_MASK_W;
  localparam integer LD_TOKQ_DEPTH = 4;
  localparam integer LD_TOKQ_AW = 2;
  localparam integer LD_CWQ_DEPTH = 2;
  localparam integer LD_CWQ_AW = 1;
  localparam integer LD_SLOTQ_DEPTH = 8;
  localparam integer LD_SLOTQ_AW = 3;
  localparam integer LD_LEDGER_DEPTH = 16;
  localparam integer LD_LEDGER_AW = 4;
  localparam integer LD_GAP_W = 6;
  localparam integer LD_LAST_N64_INT = 64 * 64 - 1;
  localparam integer LD_LAST_N128_INT = 64 * 128 - 1;
  localparam integer LD_LAST_N256_INT = 64 * 256 - 1;
  localparam [LD_BEAT_W-1:0] LD_LAST_N64 = LD_LAST_N64_INT[LD_BEAT_W-1:0];
  localparam [LD_BEAT_W-1:0] LD_LAST_N128 = LD_LAST_N128_INT[LD_BEAT_W-1:0];
  localparam [LD_BEAT_W-1:0] LD_LAST_N256 = LD_LAST_N256_INT[LD_BEAT_W-1:0];
  localparam [LD_GAP_W-1:0] LD_GAP_FULL = {LD_GAP_W{1'b1}};
  localparam [LD_CWQ_AW:0] LD_CTOK_MAX = LD_CWQ_DEPTH[LD_CWQ_AW:0];
  localparam [LD_LEDGER_AW:0] LD_LEDGER_FULL = LD_LEDGER_DEPTH[LD_LEDGER_AW:0];
  localparam [2:0] LD_LAST_USER = 3'd7;
  localparam [5:0] LD_LAST_BEAT_OF_K = 6'd63;

  // Framer states
  localparam [1:0] LD_HEAD = 2'd0;
  localparam [1:0] LD_DATA = 2'd1;
  localparam [1:0] LD_DROP = 2'd2;
  localparam [1:0] LD_SKIP = 2'd3;

  input wire clk;
  input wire rst_n;

  // Channel stream
  input wire s_chn_tvalid;
  output wire s_chn_tready;
  // verilator lint_off UNUSEDSIGNAL
  // Bits 12 to 15 and 28 to 31 of every lane are padding
  input wire [PC_AXIS_W-1:0] s_chn_tdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire [PC_CHN_TUSER_W-1:0] s_chn_tuser;
  input wire s_chn_tlast;

  // Descriptor queue head
  input wire ctl_desc_valid;
  input wire [PC_DESC_W-1:0] ctl_desc;
  output wire ld_desc_take;

  // Gram words and tokens to the inverse
  output wire ld_c_valid;
  input wire inv_c_ready;
  output wire [PC_CWORD_W-1:0] ld_c_word;
  output wire [PC_MASK_W-1:0] ld_c_mask;
  output wire [PC_TOK_W-1:0] ld_c_tok;

  // H plane ports
  input wire pow_h_req;
  input wire pow_h_pair;
  input wire [PC_HADDR_W-1:0] pow_h_addr;
  output wire ld_h_gnt;
  output wire [PC_HROW_W-1:0] ld_h_pow_rdata;
  input wire ant_h_req;
  input wire ant_h_pair;
  input wire [PC_HADDR_W-1:0] ant_h_addr;
  output wire [PC_HROW_W-1:0] ld_h_ant_rdata;

  // Pairs
  input wire [PC_NPAIR-1:0] pow_prep_done;
  input wire [PC_NPAIR-1:0] ant_use_done;
  output reg [PC_NPAIR-1:0] ld_alloc;

  // Slot records to the symbols unit
  output wire ld_slot_valid;
  input wire sym_slot_ready;
  output wire [PC_SLOT_W-1:0] ld_slot;

  output reg ld_chn_err;

  integer idx;
  integer user;
  integer lane;

  // Descriptor fields
  wire [PC_TAG_W-1:0] ld_desc_tag = ctl_desc[PC_DESC_TAG_LSB+:PC_TAG_W];
  wire [PC_NCODE_W-1:0] ld_desc_ncode = ctl_desc[PC_DESC_NCODE_LSB+:PC_NCODE_W];
  wire [PC_BLK_W-1:0] ld_desc_blocks = ctl_desc[PC_DESC_BLOCKS_LSB+:PC_BLK_W];
  wire [PC_MASK_W-1:0] ld_desc_mask = ctl_desc[PC_DESC_MASK_LSB+:PC_MASK_W];
  wire [PC_ALPHA_W-1:0] ld_desc_alpha = ctl_desc[PC_DESC_ALPHA_LSB+:PC_ALPHA_W];

  // Framer state
  reg [1:0] ld_state_q;
  reg [1:0] ld_state_d;
  reg [PC_TAG_W-1:0] ld_tag_q;
  reg [PC_TAG_W-1:0] ld_skip_tag_q;
  reg [LD_BEAT_W-1:0] ld_beat_q;

  // Slot being loaded
  reg [PC_TAG_W-1:0] ld_slot_tag_q;
  reg [PC_NCODE_W-1:0] ld_slot_ncode_q;
  reg [PC_BLK_W-1:0] ld_slot_blocks_q;
  reg [PC_MASK_W-1:0] ld_slot_mask_q;
  reg [PC_ALPHA_W-1:0] ld_slot_alpha_q;
  reg ld_slot_pair_q;
  reg [LD_BEAT_W-1:0] ld_slot_last_q;

  // Pair ownership
  reg [PC_NPAIR-1:0] ld_prep_q;
  reg [PC_NPAIR-1:0] ld_use_q;
  wire [PC_NPAIR-1:0] ld_pair_free = ~(ld_prep_q | ld_use_q);
  wire ld_free_any = |ld_pair_free;
  wire ld_free_pair = !ld_pair_free[0];

  // Queues
  wire ld_tokq_in_ready;
  wire ld_tokq_valid;
  wire [LD_TOKQ_W-1:0] ld_tokq_head;
  wire [LD_TOKQ_AW:0] ld_tokq_level;
  wire ld_cwq_valid;
  wire ld_slotq_room;
  reg [LD_CWQ_AW:0] ld_ctok_q;
  wire ld_ledger_room;

  // Beat register. A beat taken at the port is always worked on in the next
  // cycle, so the ready of a cycle must already count the beat held here.
  // TUSER and TLAST are registered every cycle, so after a cycle in which a
  // beat waited they show the beat still waiting on the port.
  reg ld_in_valid_q;
  reg ld_port_wait_q;
  reg [PC_HWORD_W-1:0] ld_in_beat_q;
  reg [PC_TAG_W-1:0] ld_in_user_q;
  reg ld_in_last_q;
  reg [PC_HWORD_W-1:0] ld_port_packed;
  wire ld_in_end = ld_in_valid_q && ld_in_last_q;

  always @(*) begin
    for (lane = 0; lane < PC_NGRP; lane = lane + 1) begin
      ld_port_packed[lane*PC_HCPLX_W+:PC_CHN_W] = s_chn_tdata[lane*PC_LANE_W+:PC_CHN_W];
      ld_port_packed[lane*PC_HCPLX_W+PC_CHN_W+:PC_CHN_W] =
          s_chn_tdata[lane*PC_LANE_W+PC_LANE_W/2+:PC_CHN_W];
    end
  end

  // Registered tag against the expected one: ahead by 1 to 7, else behind
  wire [PC_TAG_W-1:0] ld_tag_diff = ld_in_user_q - ld_tag_q;
  wire ld_tag_equal = (ld_tag_diff == {PC_TAG_W{1'b0}});
  wire ld_tag_behind = ld_tag_diff[PC_TAG_W-1];
  wire ld_tag_ahead = !ld_tag_equal && !ld_tag_behind;

  // The queue head is stale in the cycle of a registered pop,
  // so the framer makes no decision on them in that cycle
  reg ld_desc_take_q;
  wire ld_desc_fresh = ctl_desc_valid && !ld_desc_take_q;

  // A subcarrier starts only with room for its token and its Gram word
  wire ld_start_ok = ld_tokq_in_ready && (ld_ctok_q < LD_CTOK_MAX);
  wire ld_head_ok = ld_desc_fresh && ld_free_any && ld_start_ok && ld_slotq_room && ld_ledger_room;
  wire ld_skip_ok = ld_tokq_in_ready && ld_slotq_room && ld_ledger_room && ld_desc_fresh;
  wire ld_in_head = (ld_state_q == LD_HEAD);
  wire ld_in_data = (ld_state_q == LD_DATA);

  // Ready. The first beat of a packet is looked at once it has waited a
  // cycle with the beat register empty, and taken from the next cycle by the
  // registered decision. The source holds the beat meanwhile, and every
  // condition of the decision only improves while the framer waits in
  // LD_HEAD. Inside a packet the room for the next subcarrier counts the
  // token and Gram word of the registered beat, but not this cycle's pops,
  // which would put inv_c_ready in front of the port.
  reg ld_ready;
  reg ld_head_go_q;
  wire ld_head_go;
  wire ld_look = ld_in_head && ld_port_wait_q && !ld_head_go_q;
  wire ld_erase;
  wire ld_complete;
  wire [5:0] ld_next_k_beat = ld_beat_q[5:0] + {5'd0, ld_in_valid_q};
  wire ld_start_next_ok =
      ((ld_tokq_level + {{LD_TOKQ_AW{1'b0}}, ld_complete}) < LD_TOKQ_DEPTH[LD_TOKQ_AW:0]) &&
      ((ld_ctok_q + {{LD_CWQ_AW{1'b0}}, ld_complete}) < LD_CTOK_MAX);

  always @(*) begin
    case (ld_state_q)
      LD_HEAD: ld_ready = ld_in_valid_q ? !ld_in_last_q : ld_head_go_q;
      LD_DATA: ld_ready = !ld_in_end && (ld_erase || (ld_next_k_beat != 6'd0) || ld_start_next_ok);
      LD_DROP: ld_ready = !ld_in_end;
      default: ld_ready = 1'b0;
    endcase
  end

  // Ready opens one edge after the reset release, from a flop so that no path
  // runs from rst_n to the port
  reg ld_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_live_q <= 1'b0;
    end else begin
      ld_live_q <= 1'b1;
    end
  end

  assign s_chn_tready = ld_live_q && ld_ready;

  wire ld_fire = s_chn_tvalid && s_chn_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_in_valid_q  <= 1'b0;
      ld_port_wait_q <= 1'b0;
      ld_in_user_q   <= {PC_TAG_W{1'b0}};
      ld_in_last_q   <= 1'b0;
    end else begin
      ld_in_valid_q  <= ld_fire;
      ld_port_wait_q <= s_chn_tvalid && !ld_fire;
      ld_in_user_q   <= s_chn_tuser;
      ld_in_last_q   <= s_chn_tlast;
    end
  end

  always @(posedge clk) begin
    ld_in_beat_q <= ld_port_packed;
  end

  // Beat of the slot being loaded, the first one straight from the queue head
  wire ld_take_head = ld_in_valid_q && ld_in_head && ld_tag_equal;
  wire ld_load_beat = ld_take_head || (ld_in_valid_q && ld_in_data);
  wire [LD_BEAT_W-1:0] ld_beat_idx = ld_in_head ? {LD_BEAT_W{1'b0}} : ld_beat_q;
  wire [PC_NCODE_W-1:0] ld_cur_ncode = ld_in_head ? ld_desc_ncode : ld_slot_ncode_q;
  wire [PC_TAG_W-1:0] ld_cur_tag = ld_in_head ? ld_desc_tag : ld_slot_tag_q;
  wire [PC_BLK_W-1:0] ld_cur_blocks = ld_in_head ? ld_desc_blocks : ld_slot_blocks_q;
  wire [PC_MASK_W-1:0] ld_cur_mask = ld_in_head ? ld_desc_mask : ld_slot_mask_q;
  wire [PC_ALPHA_W-1:0] ld_cur_alpha = ld_in_head ? ld_desc_alpha : ld_slot_alpha_q;
  wire ld_cur_pair = ld_in_head ? ld_free_pair : ld_slot_pair_q;
  reg [LD_BEAT_W-1:0] ld_desc_last;

  always @(*) begin
    case (ld_desc_ncode)
      PC_N64:  ld_desc_last = LD_LAST_N64;
      PC_N128: ld_desc_last = LD_LAST_N128;
      default: ld_desc_last = LD_LAST_N256;
    endcase
  end

  // A first beat is never the last of 64N, which keeps the descriptor off
  // the path to the port's ready
  wire ld_at_last = ld_in_data && (ld_beat_q == ld_slot_last_q);
  wire [LD_K_W-1:0] ld_cur_k = ld_beat_idx[LD_BEAT_W-1:6];

  // Slot ends: loaded, erased by its length, or skipped
  wire ld_loaded = ld_load_beat && ld_in_last_q && ld_at_last;
  assign ld_erase = ld_load_beat && (ld_in_last_q != ld_at_last);
  assign ld_complete = ld_load_beat && (ld_beat_idx[5:0] == LD_LAST_BEAT_OF_K) && !ld_erase;
  // A skip does not wait for the descriptor of the packet's tag, because a
  // full queue of the slots in front would never let it be pushed
  wire ld_skip_enter = ld_look && ld_tag_ahead && !ld_desc_take_q;
  wire ld_skip_done = (ld_state_q == LD_SKIP) && (ld_tag_q == ld_skip_tag_q);
  wire ld_skip_one = (ld_state_q == LD_SKIP) && !ld_skip_done && ld_skip_ok;
  wire ld_slot_end = ld_loaded || ld_erase || ld_skip_one;
  wire ld_err_event = (ld_in_valid_q && ld_in_head && ld_tag_behind) || ld_skip_enter || ld_erase;

  assign ld_head_go = ld_look && (ld_tag_equal ? ld_head_ok : ld_tag_behind);
  assign ld_desc_take = ld_desc_take_q;

  // Framer transitions
  always @(*) begin
    ld_state_d = ld_state_q;
    case (ld_state_q)
      LD_HEAD: begin
        if (ld_take_head) begin
          if (ld_erase) begin
            ld_state_d = ld_in_last_q ? LD_HEAD : LD_DROP;
          end else begin
            ld_state_d = LD_DATA;
          end
        end else if (ld_in_valid_q) begin
          ld_state_d = ld_in_last_q ? LD_HEAD : LD_DROP;
        end else if (ld_skip_enter) begin
          ld_state_d = LD_SKIP;
        end
      end
      LD_DATA: begin
        if (ld_loaded) begin
          ld_state_d = LD_HEAD;
        end else if (ld_erase) begin
          ld_state_d = ld_in_last_q ? LD_HEAD : LD_DROP;
        end
      end
      LD_DROP: begin
        if (ld_in_end) begin
          ld_state_d = LD_HEAD;
        end
      end
      default: begin
        if (ld_skip_done) begin
          ld_state_d = LD_HEAD;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state_q <= LD_HEAD;
      ld_tag_q <= {PC_TAG_W{1'b0}};
      ld_skip_tag_q <= {PC_TAG_W{1'b0}};
      ld_beat_q <= {LD_BEAT_W{1'b0}};
      ld_chn_err <= 1'b0;
      ld_head_go_q <= 1'b0;
      ld_desc_take_q <= 1'b0;
    end else begin
      ld_state_q <= ld_state_d;
      ld_head_go_q <= ld_head_go;
      ld_desc_take_q <= ld_take_head || ld_skip_one;
      ld_chn_err <= ld_err_event;
      if (ld_slot_end) begin
        ld_tag_q <= ld_tag_q + 1'b1;
      end
      if (ld_skip_enter) begin
        ld_skip_tag_q <= ld_in_user_q;
      end
      if (ld_load_beat) begin
        ld_beat_q <= ld_beat_idx + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_slot_tag_q <= {PC_TAG_W{1'b0}};
      ld_slot_ncode_q <= PC_N64;
      ld_slot_blocks_q <= {PC_BLK_W{1'b0}};
      ld_slot_mask_q <= {PC_MASK_W{1'b0}};
      ld_slot_alpha_q <= {PC_ALPHA_W{1'b0}};
      ld_slot_pair_q <= 1'b0;
      ld_slot_last_q <= LD_LAST_N64;
    end else if (ld_take_head) begin
      ld_slot_tag_q <= ld_desc_tag;
      ld_slot_ncode_q <= ld_desc_ncode;
      ld_slot_blocks_q <= ld_desc_blocks;
      ld_slot_mask_q <= ld_desc_mask;
      ld_slot_alpha_q <= ld_desc_alpha;
      ld_slot_pair_q <= ld_free_pair;
      ld_slot_last_q <= ld_desc_last;
    end
  end

  // Pair allocation, pair 0 first
  wire [PC_NPAIR-1:0] ld_pair_set = {PC_NPAIR{ld_take_head}} &
      ({{(PC_NPAIR - 1) {1'b0}}, 1'b1} << ld_free_pair);
  wire [PC_NPAIR-1:0] ld_prep_clr;
  wire [PC_NPAIR-1:0] ld_use_clr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_prep_q <= {PC_NPAIR{1'b0}};
      ld_use_q  <= {PC_NPAIR{1'b0}};
      ld_alloc  <= {PC_NPAIR{1'b0}};
    end else begin
      ld_prep_q <= (ld_prep_q & ~ld_prep_clr) | ld_pair_set;
      ld_use_q  <= (ld_use_q & ~ld_use_clr) | ld_pair_set;
      ld_alloc  <= ld_pair_set;
    end
  end

  // Ledger of ended slots in order, telling which own a pair. The symbols
  // unit releases every slot in order, a skipped one too, but a skipped
  // slot's release names a pair it never had, so its pulse is dropped here.
  // The power unit ends only slots that own a pair.
  reg [LD_LEDGER_DEPTH-1:0] ld_ledger_q;
  reg [LD_LEDGER_AW:0] ld_led_wr_q;
  reg [LD_LEDGER_AW:0] ld_led_use_q;
  wire ld_use_pulse = |ant_use_done;
  wire ld_use_owned = ld_ledger_q[ld_led_use_q[LD_LEDGER_AW-1:0]];
  wire [LD_LEDGER_AW:0] ld_led_use_fill = ld_led_wr_q - ld_led_use_q;

  assign ld_ledger_room = (ld_led_use_fill != LD_LEDGER_FULL);
  assign ld_prep_clr = pow_prep_done;
  assign ld_use_clr = ant_use_done & {PC_NPAIR{ld_use_owned}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_led_wr_q  <= {(LD_LEDGER_AW + 1) {1'b0}};
      ld_led_use_q <= {(LD_LEDGER_AW + 1) {1'b0}};
    end else begin
      if (ld_slot_end) begin
        ld_led_wr_q <= ld_led_wr_q + 1'b1;
      end
      if (ld_use_pulse) begin
        ld_led_use_q <= ld_led_use_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ld_slot_end) begin
      ld_ledger_q[ld_led_wr_q[LD_LEDGER_AW-1:0]] <= !ld_skip_one;
    end
  end

  // Tokens to the inverse, in slot order. A subcarrier's token is queued when
  // its last beat arrives, and its Gram word joins it from the pipeline. An
  // abort token has first set only for a skipped slot, which has no pair.
  reg [PC_TOK_W-1:0] ld_tok;
  reg [PC_MASK_W-1:0] ld_tok_mask;
  wire ld_tok_push = ld_complete || ld_erase || ld_skip_one;

  always @(*) begin
    ld_tok = {PC_TOK_W{1'b0}};
    if (ld_skip_one) begin
      ld_tok[PC_TOK_TAG_LSB+:PC_TAG_W] = ld_desc_tag;
      ld_tok[PC_TOK_NCODE_LSB+:PC_NCODE_W] = ld_desc_ncode;
      ld_tok[PC_TOK_PAIR_BIT] = ld_free_pair;
      ld_tok[PC_TOK_FIRST_BIT] = 1'b1;
      ld_tok[PC_TOK_ABORT_BIT] = 1'b1;
      ld_tok_mask = ld_desc_mask;
    end else begin
      ld_tok[PC_TOK_K_LSB+:LD_K_W] = ld_cur_k;
      ld_tok[PC_TOK_TAG_LSB+:PC_TAG_W] = ld_cur_tag;
      ld_tok[PC_TOK_NCODE_LSB+:PC_NCODE_W] = ld_cur_ncode;
      ld_tok[PC_TOK_PAIR_BIT] = ld_cur_pair;
      ld_tok[PC_TOK_FIRST_BIT] = !ld_erase && (ld_cur_k == {LD_K_W{1'b0}});
      ld_tok[PC_TOK_LAST_BIT] = ld_loaded;
      ld_tok[PC_TOK_ABORT_BIT] = ld_erase;
      ld_tok_mask = ld_cur_mask;
    end
  end

  wire ld_tokq_out_ready;

  bz_fifo #(
      .WIDTH (LD_TOKQ_W),
      .DEPTH (LD_TOKQ_DEPTH),
      .ADDR_W(LD_TOKQ_AW)
  ) u_tokq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ld_tok_push),
      .fifo_in_ready (ld_tokq_in_ready),
      .fifo_in_data  ({ld_tok_mask, ld_tok}),
      .fifo_out_valid(ld_tokq_valid),
      .fifo_out_ready(ld_tokq_out_ready),
      .fifo_out_data (ld_tokq_head),
      .fifo_level    (ld_tokq_level)
  );

  // Rows: seven beats wait in the fill registers, the eighth completes the
  // row, which is written into all eight banks of the plane and then
  // shifted out to the Gram engine one antenna a cycle. The write reserves
  // the plane in its own cycle, from the beat register alone.
  reg [PC_HWORD_W-1:0] ld_fill_q[0:PC_NUSR-2];
  reg [PC_HROW_W-1:0] ld_row_in;
  reg [PC_HROW_W-1:0] ld_row_q;
  reg ld_row_first_q;
  reg ld_row_emit_q;
  reg ld_upd_active_q;
  reg [2:0] ld_upd_ant_q;
  wire ld_row_done = ld_load_beat && (ld_beat_idx[2:0] == LD_LAST_USER);
  wire ld_resv = ld_in_valid_q && ld_in_data && (ld_beat_q[2:0] == LD_LAST_USER);

  always @(*) begin
    for (idx = 0; idx < PC_NGRP; idx = idx + 1) begin
      for (user = 0; user < PC_NUSR - 1; user = user + 1) begin
        ld_row_in[idx*PC_HWORD_W+user*PC_HCPLX_W+:PC_HCPLX_W] =
            ld_fill_q[user][idx*PC_HCPLX_W+:PC_HCPLX_W];
      end
      ld_row_in[idx*PC_HWORD_W+(PC_NUSR-1)*PC_HCPLX_W+:PC_HCPLX_W] =
          ld_in_beat_q[idx*PC_HCPLX_W+:PC_HCPLX_W];
    end
  end

  always @(posedge clk) begin
    if (ld_load_beat && !ld_row_done) begin
      ld_fill_q[ld_beat_idx[2:0]] <= ld_in_beat_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_upd_active_q <= 1'b0;
      ld_upd_ant_q <= 3'd0;
    end else begin
      if (ld_row_done) begin
        ld_upd_active_q <= 1'b1;
        ld_upd_ant_q <= 3'd0;
      end else if (ld_upd_active_q) begin
        ld_upd_active_q <= (ld_upd_ant_q != LD_LAST_USER);
        ld_upd_ant_q <= ld_upd_ant_q + 3'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_row_first_q <= 1'b0;
      ld_row_emit_q <= 1'b0;
    end else if (ld_row_done) begin
      ld_row_first_q <= (ld_beat_idx[5:3] == 3'd0);
      ld_row_emit_q <= ld_complete;
    end
  end

  always @(posedge clk) begin
    if (ld_row_done) begin
      ld_row_q <= ld_row_in;
    end else if (ld_upd_active_q) begin
      ld_row_q <= {{PC_HWORD_W{1'b0}}, ld_row_q[PC_HROW_W-1:PC_HWORD_W]};
    end
  end

  // H planes
  bz_pc_load_hram u_hram (
      .clk           (clk),
      .rst_n         (rst_n),
      .hram_resv     (ld_resv),
      .hram_wr_go    (ld_row_done),
      .hram_wr_pair  (ld_cur_pair),
      .hram_wr_addr  (ld_beat_idx[LD_BEAT_W-1:3]),
      .hram_wr_row   (ld_row_in),
      .pow_h_req     (pow_h_req),
      .pow_h_pair    (pow_h_pair),
      .pow_h_addr    (pow_h_addr),
      .ld_h_gnt      (ld_h_gnt),
      .ld_h_pow_rdata(ld_h_pow_rdata),
      .ant_h_req     (ant_h_req),
      .ant_h_pair    (ant_h_pair),
      .ant_h_addr    (ant_h_addr),
      .ld_h_ant_rdata(ld_h_ant_rdata)
  );

  // Gram engine and normalization. The subcarrier's mask and alpha are
  // held from its last beat, and the next subcarrier's last beat is at
  // least 64 cycles later, longer than the Gram and normalization take.
  reg [PC_MASK_W-1:0] ld_sc_mask_q;
  reg [PC_ALPHA_W-1:0] ld_sc_alpha_q;
  wire ld_gram_out_valid;
  wire [LD_DIAG_BUS_W-1:0] ld_gram_diag;
  wire [LD_OFF_BUS_W-1:0] ld_gram_off;
  wire ld_norm_valid;
  wire [PC_CWORD_W-1:0] ld_norm_word;

  // verilator lint_off UNUSEDSIGNAL
  // The busy flags serve the checker
  wire ld_gram_busy;
  wire ld_norm_busy;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_sc_mask_q <= {PC_MASK_W{1'b0}};
    end else if (ld_complete) begin
      ld_sc_mask_q <= ld_cur_mask;
    end
  end

  always @(posedge clk) begin
    if (ld_complete) begin
      ld_sc_alpha_q <= ld_cur_alpha;
    end
  end

  bz_pc_load_gram u_gram (
      .clk           (clk),
      .rst_n         (rst_n),
      .gram_in_valid (ld_upd_active_q),
      .gram_in_vec   (ld_row_q[PC_HWORD_W-1:0]),
      .gram_in_first (ld_row_first_q && (ld_upd_ant_q == 3'd0)),
      .gram_in_emit  (ld_row_emit_q && (ld_upd_ant_q == LD_LAST_USER)),
      .gram_busy     (ld_gram_busy),
      .gram_out_valid(ld_gram_out_valid),
      .gram_out_diag (ld_gram_diag),
      .gram_out_off  (ld_gram_off)
  );

  bz_pc_load_norm u_norm (
      .clk           (clk),
      .rst_n         (rst_n),
      .norm_in_valid (ld_gram_out_valid),
      .norm_in_diag  (ld_gram_diag),
      .norm_in_off   (ld_gram_off),
      .norm_in_mask  (ld_sc_mask_q),
      .norm_in_alpha (ld_sc_alpha_q),
      .norm_busy     (ld_norm_busy),
      .norm_out_valid(ld_norm_valid),
      .norm_out_word (ld_norm_word)
  );

  // Gram words wait for their tokens. A word is offered at least 64 cycles
  // after the one before, which the inverse relies on.
  wire ld_head_abort = ld_tokq_head[PC_TOK_ABORT_BIT];
  wire ld_cwq_out_ready;
  reg [LD_GAP_W-1:0] ld_gap_q;
  wire ld_gap_ok = (ld_gap_q == LD_GAP_FULL);

  // Two-word queue with its head in a register of its own, which drives
  // ld_c_word, so the port sees no read multiplexer. The queue moves a cycle
  // after the inverse takes a word, which keeps inv_c_ready off the head's
  // 1,148 flops. The stale head is never offered, because the next word
  // waits 64 cycles for its gap.
  reg [PC_CWORD_W-1:0] ld_cwq_head_q;
  reg [PC_CWORD_W-1:0] ld_cwq_tail_q;
  reg [LD_CWQ_AW:0] ld_cwq_count_q;
  reg ld_cwq_pop_q;
  wire ld_cwq_head_from_tail = ld_cwq_pop_q && (ld_cwq_count_q == 2'd2);
  wire ld_cwq_head_from_in = ld_norm_valid &&
      ((ld_cwq_count_q == 2'd0) || ((ld_cwq_count_q == 2'd1) && ld_cwq_pop_q));
  wire ld_cwq_tail_from_in = ld_norm_valid && !ld_cwq_head_from_in;

  // verilator lint_off UNUSEDSIGNAL
  // The checker asserts every push against this
  wire ld_cwq_in_ready = (ld_cwq_count_q != LD_CWQ_DEPTH[LD_CWQ_AW:0]) || ld_cwq_pop_q;
  // verilator lint_on UNUSEDSIGNAL

  assign ld_cwq_valid = (ld_cwq_count_q != 2'd0);
  assign ld_c_word = ld_cwq_head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_cwq_pop_q   <= 1'b0;
      ld_cwq_count_q <= 2'd0;
    end else begin
      ld_cwq_pop_q <= ld_cwq_out_ready;
      if (ld_norm_valid && !ld_cwq_pop_q) begin
        ld_cwq_count_q <= ld_cwq_count_q + 2'd1;
      end else if (ld_cwq_pop_q && !ld_norm_valid) begin
        ld_cwq_count_q <= ld_cwq_count_q - 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (ld_cwq_head_from_tail) begin
      ld_cwq_head_q <= ld_cwq_tail_q;
    end else if (ld_cwq_head_from_in) begin
      ld_cwq_head_q <= ld_norm_word;
    end
    if (ld_cwq_tail_from_in) begin
      ld_cwq_tail_q <= ld_norm_word;
    end
  end

  assign ld_c_valid = ld_tokq_valid && (ld_head_abort || (ld_cwq_valid && ld_gap_ok));
  assign ld_c_tok = ld_tokq_head[PC_TOK_W-1:0];
  assign ld_c_mask = ld_tokq_head[PC_TOK_W+:PC_MASK_W];
  assign ld_tokq_out_ready = inv_c_ready && ld_c_valid;
  assign ld_cwq_out_ready = ld_tokq_out_ready && !ld_head_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_ctok_q <= {(LD_CWQ_AW + 1) {1'b0}};
      ld_gap_q  <= LD_GAP_FULL;
    end else begin
      if (ld_complete && !ld_cwq_out_ready) begin
        ld_ctok_q <= ld_ctok_q + 1'b1;
      end else if (ld_cwq_out_ready && !ld_complete) begin
        ld_ctok_q <= ld_ctok_q - 1'b1;
      end
      if (ld_cwq_out_ready) begin
        ld_gap_q <= {LD_GAP_W{1'b0}};
      end else if (!ld_gap_ok) begin
        ld_gap_q <= ld_gap_q + 1'b1;
      end
    end
  end

  // Slot records
  reg [PC_SLOT_W-1:0] ld_rec;

  always @(*) begin
    ld_rec = {PC_SLOT_W{1'b0}};
    if (ld_skip_one) begin
      ld_rec[PC_SLOT_TAG_LSB+:PC_TAG_W] = ld_desc_tag;
      ld_rec[PC_SLOT_NCODE_LSB+:PC_NCODE_W] = ld_desc_ncode;
      ld_rec[PC_SLOT_BLOCKS_LSB+:PC_BLK_W] = ld_desc_blocks;
      ld_rec[PC_SLOT_MASK_LSB+:PC_MASK_W] = ld_desc_mask;
      ld_rec[PC_SLOT_PAIR_BIT] = ld_free_pair;
      ld_rec[PC_SLOT_ERASED_BIT] = 1'b1;
    end else begin
      ld_rec[PC_SLOT_TAG_LSB+:PC_TAG_W] = ld_cur_tag;
      ld_rec[PC_SLOT_NCODE_LSB+:PC_NCODE_W] = ld_cur_ncode;
      ld_rec[PC_SLOT_BLOCKS_LSB+:PC_BLK_W] = ld_cur_blocks;
      ld_rec[PC_SLOT_MASK_LSB+:PC_MASK_W] = ld_cur_mask;
      ld_rec[PC_SLOT_PAIR_BIT] = ld_cur_pair;
      ld_rec[PC_SLOT_ERASED_BIT] = ld_erase;
    end
  end

  // The record enters its queue a cycle after the slot ends, which takes the
  // queue's write off the path from the stream's tag
  reg ld_rec_push_q;
  reg [PC_SLOT_W-1:0] ld_rec_q;
  wire [LD_SLOTQ_AW:0] ld_slotq_level;

  // verilator lint_off UNUSEDSIGNAL
  // The level tells the room, the checker asserts each push against this
  wire ld_slotq_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  assign ld_slotq_room = (ld_slotq_level + {{LD_SLOTQ_AW{1'b0}}, ld_rec_push_q}) <
      LD_SLOTQ_DEPTH[LD_SLOTQ_AW:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_rec_push_q <= 1'b0;
      ld_rec_q <= {PC_SLOT_W{1'b0}};
    end else begin
      ld_rec_push_q <= ld_slot_end;
      if (ld_slot_end) begin
        ld_rec_q <= ld_rec;
      end
    end
  end

  bz_fifo #(
      .WIDTH (PC_SLOT_W),
      .DEPTH (LD_SLOTQ_DEPTH),
      .ADDR_W(LD_SLOTQ_AW)
  ) u_slotq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ld_rec_push_q),
      .fifo_in_ready (ld_slotq_in_ready),
      .fifo_in_data  (ld_rec_q),
      .fifo_out_valid(ld_slot_valid),
      .fifo_out_ready(sym_slot_ready),
      .fifo_out_data (ld_slot),
      .fifo_level    (ld_slotq_level)
  );

endmodule
