// Symbols unit of the precoder. The framer takes the slot records from the
// loader in tag order, through a one-record register so that the record
// handshake has no path through the unit, and checks each block's tag and
// index at its first beat, which waits in a one-beat register so that the
// stream's ready comes from registers. It issues one item at most every eight cycles: a subcarrier to
// precode, a zero subcarrier of an erased slot, or the release marker that
// ends a slot. Items carry a credit on the control FIFO from the issue until
// the antennas unit takes them, so the data path never has to stall.
module bz_pc_sym (
    clk,
    rst_n,
    s_sym_tvalid,
    s_sym_tready,
    s_sym_tdata,
    s_sym_tuser,
    s_sym_tlast,
    ld_slot_valid,
    sym_slot_ready,
    ld_slot,
    pow_beta_ready,
    pow_bm0,
    pow_be0,
    pow_bm1,
    pow_be1,
    sym_a_req,
    sym_a_pair,
    sym_a_addr,
    inv_a_sym_rdata,
    sym_u_valid,
    ant_u_ready,
    sym_u,
    sym_u_f,
    sym_u_k,
    sym_u_ncode,
    sym_u_pair,
    sym_u_tag,
    sym_u_block,
    sym_u_zero,
    sym_u_erased_all,
    sym_u_erased_last,
    sym_u_release,
    sym_err,
    sym_skip,
    sym_skip_count
);

  `include "bz_pc_defs.vh"

  localparam integer SYM_Q_DEPTH = 4;
  localparam integer SYM_Q_ADDR_W = 2;
  localparam integer SYM_K_W = PC_LOG2NMAX;
  localparam [SYM_K_W-1:0] SYM_K_LAST_64 = 8'd63;
  localparam [SYM_K_W-1:0] SYM_K_LAST_128 = 8'd127;
  localparam [SYM_K_W-1:0] SYM_K_LAST_256 = 8'd255;
  localparam integer SYM_GAP_W = 3;
  localparam integer SYM_STATE_W = 3;

  // Control record of an item: {release, erased_last, erased_all, zero,
  // block, tag, pair, ncode, k}
  localparam integer SYM_C_K_LSB = 0;
  localparam integer SYM_C_NCODE_LSB = SYM_C_K_LSB + SYM_K_W;
  localparam integer SYM_C_PAIR_BIT = SYM_C_NCODE_LSB + PC_NCODE_W;
  localparam integer SYM_C_TAG_LSB = SYM_C_PAIR_BIT + 1;
  localparam integer SYM_C_BLK_LSB = SYM_C_TAG_LSB + PC_TAG_W;
  localparam integer SYM_C_ZERO_BIT = SYM_C_BLK_LSB + PC_BLK_W;
  localparam integer SYM_C_ALL_BIT = SYM_C_ZERO_BIT + 1;
  localparam integer SYM_C_LAST_BIT = SYM_C_ALL_BIT + 1;
  localparam integer SYM_C_REL_BIT = SYM_C_LAST_BIT + 1;
  localparam integer SYM_C_W = SYM_C_REL_BIT + 1;
  localparam integer SYM_D_W = PC_UVEC_W + PC_F_W;

  localparam [SYM_GAP_W-1:0] SYM_GAP = 3'd7;

  // Framer states
  localparam [SYM_STATE_W-1:0] SYM_HEAD = 3'd0;
  localparam [SYM_STATE_W-1:0] SYM_REL = 3'd1;
  localparam [SYM_STATE_W-1:0] SYM_SKIP = 3'd2;
  localparam [SYM_STATE_W-1:0] SYM_DATA = 3'd3;
  localparam [SYM_STATE_W-1:0] SYM_PAD = 3'd4;
  localparam [SYM_STATE_W-1:0] SYM_TAIL = 3'd5;
  localparam [SYM_STATE_W-1:0] SYM_DROP = 3'd6;
  localparam [SYM_STATE_W-1:0] SYM_BEND = 3'd7;

  input wire clk;
  input wire rst_n;

  // Symbol stream
  input wire s_sym_tvalid;
  output wire s_sym_tready;
  input wire [PC_AXIS_W-1:0] s_sym_tdata;
  input wire [PC_SYM_TUSER_W-1:0] s_sym_tuser;
  input wire s_sym_tlast;

  // Slot records
  input wire ld_slot_valid;
  output wire sym_slot_ready;
  input wire [PC_SLOT_W-1:0] ld_slot;

  // beta of each pair
  input wire [PC_NPAIR-1:0] pow_beta_ready;
  input wire [PC_BM_W-1:0] pow_bm0;
  input wire [PC_BE_W-1:0] pow_be0;
  input wire [PC_BM_W-1:0] pow_bm1;
  input wire [PC_BE_W-1:0] pow_be1;

  // A buffer of the pair in use
  output wire sym_a_req;
  output wire sym_a_pair;
  output wire [PC_AADDR_W-1:0] sym_a_addr;
  input wire [PC_AWORD_W-1:0] inv_a_sym_rdata;

  // Records to the antennas unit
  output wire sym_u_valid;
  input wire ant_u_ready;
  output wire [PC_UVEC_W-1:0] sym_u;
  output wire [PC_F_W-1:0] sym_u_f;
  output wire [SYM_K_W-1:0] sym_u_k;
  output wire [PC_NCODE_W-1:0] sym_u_ncode;
  output wire sym_u_pair;
  output wire [PC_TAG_W-1:0] sym_u_tag;
  output wire [PC_BLK_W-1:0] sym_u_block;
  output wire sym_u_zero;
  output wire sym_u_erased_all;
  output wire sym_u_erased_last;
  output wire sym_u_release;

  // Counter events
  output reg sym_err;
  output reg sym_skip;
  output reg [PC_BLK_W-1:0] sym_skip_count;

  // Framer
  reg [SYM_STATE_W-1:0] sym_state_q;
  reg [SYM_STATE_W-1:0] sym_state_d;
  reg [PC_TAG_W-1:0] sym_tag_q;
  reg [PC_TAG_W-1:0] sym_skip_tag_q;
  reg sym_act_q;
  reg [PC_SLOT_W-1:0] sym_slot_q;
  reg sym_rel_q;
  reg [PC_BLK_W-1:0] sym_blk_q;
  reg [PC_BLK_W-1:0] sym_cur_blk_q;
  reg [SYM_K_W-1:0] sym_k_q;
  reg [SYM_GAP_W-1:0] sym_gap_q;

  // Slot record register
  reg sym_rec_valid_q;
  reg [PC_SLOT_W-1:0] sym_rec_q;

  // Decisions of the cycle
  reg sym_take;
  reg sym_accept;
  // verilator lint_off UNUSEDSIGNAL
  // The beats the framer takes, which the checker holds against the ports
  reg sym_pop;
  // verilator lint_on UNUSEDSIGNAL
  reg sym_issue;
  reg sym_issue_data;
  reg sym_issue_rel;
  reg sym_issue_last;
  reg sym_slot_end;
  reg sym_err_event;
  reg sym_skip_event;
  reg [PC_BLK_W-1:0] sym_skip_amount;

  // Issued item
  reg sym_iss_valid_q;
  reg sym_iss_zero_q;
  reg sym_iss_pair_q;
  reg [SYM_K_W-1:0] sym_iss_k_q;
  reg [PC_AXIS_W-1:0] sym_iss_sym_q;
  reg [PC_BM_W-1:0] sym_iss_bm_q;
  reg [PC_BE_W-1:0] sym_iss_be_q;

  // First-beat register. In SYM_HEAD a packet's first beat is taken into it
  // once the current slot can start a block, or a cycle after it was seen to
  // be behind, and the framer decides on the register. Other beats go to
  // the framer straight from the stream.
  reg sym_hold_valid_q;
  reg [PC_AXIS_W-1:0] sym_hold_data_q;
  reg [PC_SYM_TUSER_W-1:0] sym_hold_user_q;
  reg sym_hold_last_q;
  reg sym_peek_q;
  reg [PC_NPAIR-1:0] sym_beta_ready_q;
  wire sym_in_head = (sym_state_q == SYM_HEAD);
  wire sym_fire = s_sym_tvalid && s_sym_tready;
  wire sym_hold_load = sym_fire && sym_in_head;

  // The port and the framer's view of it open one edge after the reset
  // release, from a flop so that no path runs from rst_n to the port
  reg sym_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_live_q <= 1'b0;
    end else begin
      sym_live_q <= 1'b1;
    end
  end

  // The beat the framer looks at
  wire sym_head_valid = sym_hold_valid_q || (!sym_in_head && s_sym_tvalid && sym_live_q);
  wire [PC_AXIS_W-1:0] sym_head_data = sym_hold_valid_q ? sym_hold_data_q : s_sym_tdata;
  wire [PC_SYM_TUSER_W-1:0] sym_head_user = sym_hold_valid_q ? sym_hold_user_q : s_sym_tuser;
  wire sym_head_last = sym_hold_valid_q ? sym_hold_last_q : s_sym_tlast;

  // verilator lint_off UNUSEDSIGNAL
  // No level is needed, and the data FIFO's valid implies the control FIFO's
  wire [SYM_Q_ADDR_W:0] sym_cq_level;
  wire [SYM_Q_ADDR_W:0] sym_dq_level;
  wire sym_cq_valid;
  // verilator lint_on UNUSEDSIGNAL

  // Current slot fields
  wire sym_slot_erased = sym_slot_q[PC_SLOT_ERASED_BIT];
  wire sym_slot_pair = sym_slot_q[PC_SLOT_PAIR_BIT];
  wire [PC_MASK_W-1:0] sym_slot_mask = sym_slot_q[PC_SLOT_MASK_LSB+:PC_MASK_W];
  wire [PC_BLK_W-1:0] sym_slot_blocks = sym_slot_q[PC_SLOT_BLOCKS_LSB+:PC_BLK_W];
  wire [PC_NCODE_W-1:0] sym_slot_ncode = sym_slot_q[PC_SLOT_NCODE_LSB+:PC_NCODE_W];

  wire [PC_TAG_W-1:0] sym_head_tag = sym_head_user[PC_BLK_W+:PC_TAG_W];
  wire [PC_BLK_W-1:0] sym_head_blk = sym_head_user[PC_BLK_W-1:0];
  wire [PC_TAG_W-1:0] sym_tag_diff = sym_head_tag - sym_tag_q;
  wire sym_behind = sym_tag_diff[PC_TAG_W-1];
  wire sym_ahead = !sym_behind && (sym_tag_diff != {PC_TAG_W{1'b0}});
  wire sym_blk_next = (sym_head_blk == sym_blk_q);
  wire sym_blk_ahead = (sym_head_blk > sym_blk_q) && (sym_head_blk < sym_slot_blocks);
  wire sym_beta_ok = sym_slot_erased || pow_beta_ready[sym_slot_pair];
  wire sym_blk_final = (sym_blk_q == sym_slot_blocks);
  reg [SYM_K_W-1:0] sym_k_last;
  wire sym_at_last = (sym_k_q == sym_k_last);

  // Control and data FIFOs towards the antennas unit
  wire sym_cq_ready;
  wire [SYM_C_W-1:0] sym_cq_in;
  wire [SYM_C_W-1:0] sym_cq_out;
  wire sym_dq_in_valid;
  wire [SYM_D_W-1:0] sym_dq_in;
  wire [SYM_D_W-1:0] sym_dq_out;
  wire sym_xfer = sym_u_valid && ant_u_ready;
  wire sym_slot_ok = (sym_gap_q == {SYM_GAP_W{1'b0}}) && sym_cq_ready;

  wire sym_first_now;
  wire [PC_BLK_W-1:0] sym_issue_blk = sym_accept ? sym_head_blk : sym_cur_blk_q;
  wire [PC_UVEC_W-1:0] sym_dp_u;
  wire [PC_F_W-1:0] sym_dp_f;

  // The first beat of a block that can start is issued as it is decided,
  // the cycle after it was taken, so a stream at line rate sees no
  // backpressure. A one-beat block goes the long way to keep its two errors
  // in separate cycles.
  assign sym_first_now = sym_in_head && sym_act_q && sym_head_valid &&
      !sym_behind && !sym_ahead && (sym_blk_next || sym_blk_ahead) && sym_beta_ok &&
      sym_slot_ok && !sym_head_last;

  // A first beat is taken when the current slot could start a block with it.
  // beta ready is registered here, which only delays a start by a cycle,
  // because a slot's pair cannot lose its beta while the slot is current.
  wire sym_head_open = sym_act_q && (sym_slot_erased || sym_beta_ready_q[sym_slot_pair]) &&
      sym_slot_ok;
  wire [PC_TAG_W-1:0] sym_port_diff = s_sym_tuser[PC_BLK_W+:PC_TAG_W] - sym_tag_q;
  wire sym_port_behind = sym_port_diff[PC_TAG_W-1];

  assign s_sym_tready = sym_live_q && !sym_hold_valid_q &&
      (sym_in_head ? (sym_head_open || sym_peek_q) :
                     ((sym_state_q == SYM_DATA) && sym_slot_ok) ||
                     (sym_state_q == SYM_TAIL) || (sym_state_q == SYM_DROP));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_hold_valid_q <= 1'b0;
      sym_peek_q <= 1'b0;
      sym_beta_ready_q <= {PC_NPAIR{1'b0}};
    end else begin
      sym_beta_ready_q <= pow_beta_ready;
      sym_peek_q <= sym_in_head && !sym_hold_valid_q && s_sym_tvalid && !sym_fire &&
          sym_port_behind;
      if (sym_hold_load) begin
        sym_hold_valid_q <= 1'b1;
      end else if (sym_pop) begin
        sym_hold_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_hold_user_q <= {PC_SYM_TUSER_W{1'b0}};
      sym_hold_last_q <= 1'b0;
    end else if (sym_hold_load) begin
      sym_hold_user_q <= s_sym_tuser;
      sym_hold_last_q <= s_sym_tlast;
    end
  end

  always @(posedge clk) begin
    if (sym_hold_load) begin
      sym_hold_data_q <= s_sym_tdata;
    end
  end

  always @(*) begin
    case (sym_slot_ncode)
      PC_N64:  sym_k_last = SYM_K_LAST_64;
      PC_N128: sym_k_last = SYM_K_LAST_128;
      default: sym_k_last = SYM_K_LAST_256;
    endcase
  end

  // Framer decisions
  always @(*) begin
    sym_state_d = sym_state_q;
    sym_take = 1'b0;
    sym_accept = 1'b0;
    sym_pop = 1'b0;
    sym_issue = 1'b0;
    sym_issue_data = 1'b0;
    sym_issue_rel = 1'b0;
    sym_issue_last = 1'b0;
    sym_slot_end = 1'b0;
    sym_err_event = 1'b0;
    sym_skip_event = 1'b0;
    sym_skip_amount = {PC_BLK_W{1'b0}};

    case (sym_state_q)
      SYM_HEAD: begin
        if (sym_head_valid && sym_behind) begin
          sym_state_d   = SYM_DROP;
          sym_err_event = 1'b1;
        end else if (!sym_act_q) begin
          // A slot is taken as soon as its record arrives, so an erased
          // slot releases its pair without waiting for a block
          if (sym_rec_valid_q) begin
            sym_take = 1'b1;
            if (sym_rec_q[PC_SLOT_ERASED_BIT]) begin
              sym_state_d = SYM_REL;
            end
          end
        end else if (sym_head_valid) begin
          if (sym_ahead) begin
            sym_state_d   = SYM_SKIP;
            sym_err_event = 1'b1;
          end else if (sym_blk_next || sym_blk_ahead) begin
            if (sym_beta_ok) begin
              sym_state_d = SYM_DATA;
              sym_accept = 1'b1;
              sym_issue = sym_first_now;
              sym_issue_data = sym_first_now;
              sym_pop = sym_first_now;
              sym_err_event = sym_blk_ahead;
              sym_skip_event = sym_blk_ahead;
              sym_skip_amount = sym_head_blk - sym_blk_q;
            end
          end else begin
            sym_state_d   = SYM_DROP;
            sym_err_event = 1'b1;
          end
        end
      end

      SYM_REL: begin
        if (sym_slot_ok) begin
          sym_issue = 1'b1;
          sym_issue_rel = 1'b1;
          sym_state_d = SYM_HEAD;
        end
      end

      SYM_SKIP: begin
        if (sym_tag_q == sym_skip_tag_q) begin
          sym_state_d = SYM_HEAD;
        end else if (!sym_act_q) begin
          sym_take = sym_rec_valid_q;
        end else if (sym_rel_q || sym_slot_ok) begin
          sym_issue = !sym_rel_q;
          sym_issue_rel = !sym_rel_q;
          sym_slot_end = 1'b1;
          sym_skip_event = !sym_blk_final;
          sym_skip_amount = sym_slot_blocks - sym_blk_q;
        end
      end

      SYM_DATA: begin
        if (sym_head_valid && sym_slot_ok) begin
          sym_issue = 1'b1;
          sym_issue_data = 1'b1;
          sym_pop = 1'b1;
          if (sym_at_last) begin
            sym_issue_last = !sym_head_last;
            sym_err_event  = !sym_head_last;
            sym_state_d    = sym_head_last ? SYM_BEND : SYM_TAIL;
          end else if (sym_head_last) begin
            sym_err_event = 1'b1;
            sym_state_d   = SYM_PAD;
          end
        end
      end

      SYM_PAD: begin
        if (sym_slot_ok) begin
          sym_issue = 1'b1;
          if (sym_at_last) begin
            sym_issue_last = 1'b1;
            sym_state_d = SYM_BEND;
          end
        end
      end

      SYM_TAIL: begin
        if (sym_head_valid) begin
          sym_pop = 1'b1;
          if (sym_head_last) begin
            sym_state_d = SYM_BEND;
          end
        end
      end

      SYM_DROP: begin
        if (sym_head_valid) begin
          sym_pop = 1'b1;
          if (sym_head_last) begin
            sym_state_d = SYM_HEAD;
          end
        end
      end

      default: begin
        if (!sym_blk_final) begin
          sym_state_d = SYM_HEAD;
        end else if (sym_rel_q || sym_slot_ok) begin
          sym_issue = !sym_rel_q;
          sym_issue_rel = !sym_rel_q;
          sym_slot_end = 1'b1;
          sym_state_d = SYM_HEAD;
        end
      end
    endcase
  end

  // Slot record register, filled when empty and emptied by the framer's take
  assign sym_slot_ready = !sym_rec_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_rec_valid_q <= 1'b0;
    end else if (sym_rec_valid_q) begin
      sym_rec_valid_q <= !sym_take;
    end else begin
      sym_rec_valid_q <= ld_slot_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_rec_q <= {PC_SLOT_W{1'b0}};
    end else if (!sym_rec_valid_q && ld_slot_valid) begin
      sym_rec_q <= ld_slot;
    end
  end

  // Framer state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_state_q <= SYM_HEAD;
      sym_tag_q <= {PC_TAG_W{1'b0}};
      sym_skip_tag_q <= {PC_TAG_W{1'b0}};
      sym_act_q <= 1'b0;
      sym_slot_q <= {PC_SLOT_W{1'b0}};
      sym_rel_q <= 1'b0;
      sym_blk_q <= {PC_BLK_W{1'b0}};
      sym_cur_blk_q <= {PC_BLK_W{1'b0}};
      sym_k_q <= {SYM_K_W{1'b0}};
      sym_gap_q <= {SYM_GAP_W{1'b0}};
      sym_err <= 1'b0;
      sym_skip <= 1'b0;
      sym_skip_count <= {PC_BLK_W{1'b0}};
    end else begin
      sym_state_q <= sym_state_d;
      sym_err <= sym_err_event;
      sym_skip <= sym_skip_event;
      sym_skip_count <= sym_skip_event ? sym_skip_amount : {PC_BLK_W{1'b0}};

      if (sym_state_q == SYM_HEAD && sym_head_valid) begin
        sym_skip_tag_q <= sym_head_tag;
      end

      if (sym_take) begin
        sym_act_q  <= 1'b1;
        sym_slot_q <= sym_rec_q;
        sym_rel_q  <= 1'b0;
        sym_blk_q  <= {PC_BLK_W{1'b0}};
      end else if (sym_slot_end) begin
        sym_act_q <= 1'b0;
        sym_tag_q <= sym_tag_q + 1'b1;
      end else if (sym_issue_rel) begin
        sym_rel_q <= 1'b1;
      end

      if (sym_accept) begin
        sym_blk_q <= sym_head_blk + 1'b1;
        sym_cur_blk_q <= sym_head_blk;
      end

      // Back to 0 after a block's last subcarrier, ready for the next block
      if (sym_issue && !sym_issue_rel) begin
        sym_k_q <= sym_at_last ? {SYM_K_W{1'b0}} : sym_k_q + 1'b1;
      end

      if (sym_issue) begin
        sym_gap_q <= SYM_GAP;
      end else if (sym_gap_q != {SYM_GAP_W{1'b0}}) begin
        sym_gap_q <= sym_gap_q - 1'b1;
      end
    end
  end

  // Issued item, held for the data path until the next issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_iss_valid_q <= 1'b0;
      sym_iss_zero_q <= 1'b0;
      sym_iss_pair_q <= 1'b0;
      sym_iss_k_q <= {SYM_K_W{1'b0}};
    end else begin
      sym_iss_valid_q <= sym_issue;
      if (sym_issue) begin
        sym_iss_zero_q <= sym_slot_erased || sym_issue_rel;
        sym_iss_pair_q <= sym_slot_pair;
        sym_iss_k_q <= sym_k_q;
      end
    end
  end

  always @(posedge clk) begin
    if (sym_issue) begin
      sym_iss_bm_q <= {PC_BM_W{1'b0}};
      sym_iss_be_q <= {PC_BE_W{1'b0}};
      if (!sym_slot_erased && !sym_issue_rel) begin
        sym_iss_bm_q <= sym_slot_pair ? pow_bm1 : pow_bm0;
        sym_iss_be_q <= sym_slot_pair ? pow_be1 : pow_be0;
      end
    end
  end

  // Symbols of masked users and of missing or erased subcarriers are 0
  genvar gu;
  generate
    for (gu = 0; gu < PC_NUSR; gu = gu + 1) begin : g_lane
      always @(posedge clk) begin
        if (sym_issue) begin
          if (sym_issue_data && !sym_slot_erased && sym_slot_mask[gu]) begin
            sym_iss_sym_q[gu*PC_LANE_W+:PC_LANE_W] <= sym_head_data[gu*PC_LANE_W+:PC_LANE_W];
          end else begin
            sym_iss_sym_q[gu*PC_LANE_W+:PC_LANE_W] <= {PC_LANE_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  assign sym_a_req  = sym_iss_valid_q && !sym_iss_zero_q;
  assign sym_a_pair = sym_iss_pair_q;
  assign sym_a_addr = sym_iss_k_q;

  bz_pc_sym_dp u_dp (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_issue       (sym_iss_valid_q),
      .dp_sym         (sym_iss_sym_q),
      .dp_bm          (sym_iss_bm_q),
      .dp_be          (sym_iss_be_q),
      .dp_zero        (sym_iss_zero_q),
      .inv_a_sym_rdata(inv_a_sym_rdata),
      .dp_out_valid   (sym_dq_in_valid),
      .dp_out_u       (sym_dp_u),
      .dp_out_f       (sym_dp_f)
  );

  // The control FIFO takes an item at its issue and the data FIFO when its
  // data leaves the pipeline, so the control FIFO's space is the credit
  assign sym_cq_in = {
    sym_issue_rel,
    sym_issue_last,
    sym_slot_erased,
    sym_slot_erased || sym_issue_rel,
    sym_issue_blk,
    sym_tag_q,
    sym_slot_pair,
    sym_slot_ncode,
    sym_issue_rel ? {SYM_K_W{1'b0}} : sym_k_q
  };

  bz_fifo #(
      .WIDTH (SYM_C_W),
      .DEPTH (SYM_Q_DEPTH),
      .ADDR_W(SYM_Q_ADDR_W)
  ) u_cq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (sym_issue),
      .fifo_in_ready (sym_cq_ready),
      .fifo_in_data  (sym_cq_in),
      .fifo_out_valid(sym_cq_valid),
      .fifo_out_ready(sym_xfer),
      .fifo_out_data (sym_cq_out),
      .fifo_level    (sym_cq_level)
  );

  assign sym_dq_in = {sym_dp_f, sym_dp_u};

  // verilator lint_off PINCONNECTEMPTY
  // The control FIFO's credit bounds the data FIFO, so its ready is not needed
  bz_fifo #(
      .WIDTH (SYM_D_W),
      .DEPTH (SYM_Q_DEPTH),
      .ADDR_W(SYM_Q_ADDR_W)
  ) u_dq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (sym_dq_in_valid),
      .fifo_in_ready (),
      .fifo_in_data  (sym_dq_in),
      .fifo_out_valid(sym_u_valid),
      .fifo_out_ready(sym_xfer),
      .fifo_out_data (sym_dq_out),
      .fifo_level    (sym_dq_level)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign sym_u = sym_dq_out[PC_UVEC_W-1:0];
  assign sym_u_f = sym_dq_out[PC_UVEC_W+:PC_F_W];
  assign sym_u_k = sym_cq_out[SYM_C_K_LSB+:SYM_K_W];
  assign sym_u_ncode = sym_cq_out[SYM_C_NCODE_LSB+:PC_NCODE_W];
  assign sym_u_pair = sym_cq_out[SYM_C_PAIR_BIT];
  assign sym_u_tag = sym_cq_out[SYM_C_TAG_LSB+:PC_TAG_W];
  assign sym_u_block = sym_cq_out[SYM_C_BLK_LSB+:PC_BLK_W];
  assign sym_u_zero = sym_cq_out[SYM_C_ZERO_BIT];
  assign sym_u_erased_all = sym_cq_out[SYM_C_ALL_BIT];
  assign sym_u_erased_last = sym_cq_out[SYM_C_LAST_BIT];
  assign sym_u_release = sym_cq_out[SYM_C_REL_BIT];

endmodule
