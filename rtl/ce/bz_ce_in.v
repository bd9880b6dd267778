// Ingress of the estimator. Between packets the framer looks at the waiting
// first beat's tag and block, then accepts the packet into the pilot RAMs,
// drops it through TLAST, or erases the slots that the tag skipped. Accepted
// beats are multiplied by conj(X), whose table index follows the Zadoff-Chu
// phase by adds only, and the slot token goes to the IDFT once both blocks are
// written, or at once for an erased slot.
module bz_ce_in (
    clk,
    rst_n,
    s_pil_tvalid,
    s_pil_tready,
    s_pil_tdata,
    s_pil_tuser,
    s_pil_tlast,
    ctrl_desc_valid,
    ctrl_desc_rec,
    in_desc_pop,
    in_tok_valid,
    in_tok_rec,
    idft_tok_ready,
    idft_pil_rd_en,
    idft_pil_rd_addr,
    in_pil_rd_a,
    in_pil_rd_b,
    idft_pil_release,
    in_err_inc
);

  `include "bz_ce_defs.vh"

  localparam integer IN_NCODE_W = CE_REC_TAG_LSB - CE_REC_NCODE_LSB;
  localparam integer IN_ERR_INC_W = 2;
  localparam integer IN_GRP_W = 3;
  localparam integer IN_LAT = 5;
  localparam integer IN_BUF_W = CE_AXIS_W + CE_PIL_TUSER_W + 1;
  localparam integer IN_BUF_DEPTH = 4;
  localparam integer IN_BUF_ADDR_W = 2;
  localparam integer IN_BEATS_INT = CE_NMAX * CE_NGRP - 1;
  localparam integer IN_LAST_GRP_INT = CE_NGRP - 1;
  localparam [CE_PIL_ADDR_W-1:0] IN_BEATS_MAX = IN_BEATS_INT[CE_PIL_ADDR_W-1:0];
  localparam [CE_ZC_ADDR_W-1:0] IN_ZC_ZERO = {CE_ZC_ADDR_W{1'b0}};
  localparam [IN_GRP_W-1:0] IN_LAST_GRP = IN_LAST_GRP_INT[IN_GRP_W-1:0];

  // Framer states
  localparam [1:0] IN_HEAD = 2'd0;
  localparam [1:0] IN_DATA = 2'd1;
  localparam [1:0] IN_DROP = 2'd2;
  localparam [1:0] IN_SKIP = 2'd3;

  input wire clk;
  input wire rst_n;

  // Pilot stream
  input wire s_pil_tvalid;
  output wire s_pil_tready;
  input wire [CE_AXIS_W-1:0] s_pil_tdata;
  input wire [CE_PIL_TUSER_W-1:0] s_pil_tuser;
  input wire s_pil_tlast;

  // Queue head
  input wire ctrl_desc_valid;
  input wire [CE_REC_W-1:0] ctrl_desc_rec;
  output wire in_desc_pop;

  // Slot token
  output wire in_tok_valid;
  output wire [CE_REC_W-1:0] in_tok_rec;
  input wire idft_tok_ready;

  // Pilot RAM read port
  input wire idft_pil_rd_en;
  input wire [CE_PIL_ADDR_W-1:0] idft_pil_rd_addr;
  output wire [CE_NLANE*CE_PIL_WORD_W-1:0] in_pil_rd_a;
  output wire [CE_NLANE*CE_PIL_WORD_W-1:0] in_pil_rd_b;
  input wire idft_pil_release;

  output wire [IN_ERR_INC_W-1:0] in_err_inc;

  // Framer
  reg [1:0] in_state_q;
  reg [1:0] in_state_d;
  reg in_tready_q;
  reg [CE_TAG_W-1:0] in_tag_q;
  reg in_blk_q;
  reg in_erased_q;
  reg [CE_REC_W-1:0] in_slot_rec_q;
  reg [CE_TAG_W-1:0] in_skip_tag_q;
  reg in_err_q;
  reg in_desc_valid_q;

  // Decisions of the cycle
  reg in_pop;
  reg in_take_a;
  reg in_take_b;
  reg in_erase_head;
  reg in_erase_slot;
  reg in_slot_end;
  reg in_slot_erased;
  reg in_slot_done;
  reg in_err_event;

  // Block being written
  reg in_wr_blk_q;
  reg [CE_PIL_ADDR_W-1:0] in_beat_q;
  reg [CE_PIL_ADDR_W-1:0] in_last_beat_q;
  reg [CE_ZC_ADDR_W-1:0] in_zc_idx_q;
  reg [CE_ZC_ADDR_W-1:0] in_zc_delta_q;
  reg [CE_ZC_ADDR_W-1:0] in_zc_step_q;

  // Token and pilot RAM ownership
  reg in_tok_valid_q;
  reg [CE_REC_W-1:0] in_tok_rec_q;
  reg in_tok_wait_q;
  reg in_ram_idft_q;

  // Write pipeline
  reg [IN_LAT-1:1] in_valid_q;
  reg [IN_LAT-1:1] in_wblk_q;
  reg [IN_LAT-1:1] in_done_q;
  reg [CE_PIL_ADDR_W-1:0] in_addr_s1;
  reg [CE_PIL_ADDR_W-1:0] in_addr_s2;
  reg [CE_PIL_ADDR_W-1:0] in_addr_s3;
  reg [CE_PIL_ADDR_W-1:0] in_addr_s4;
  reg in_valid_s5;
  reg in_wblk_s5;
  reg in_done_s5;
  reg [CE_PIL_ADDR_W-1:0] in_addr_s5;

  wire [CE_TAG_W-1:0] in_pkt_tag;
  wire [CE_BLK_W-1:0] in_pkt_blk;
  wire [CE_TAG_W-1:0] in_tag_diff;
  wire in_pkt_ahead;
  wire in_pkt_behind;
  wire in_pkt_bad_blk;
  wire in_pkt_b;
  wire in_tok_free;
  wire in_ram_free;
  wire in_fire;
  wire in_last_beat;
  wire [IN_NCODE_W-1:0] in_setup_ncode;
  wire [CE_Q_W-1:0] in_setup_root;
  reg [IN_NCODE_W-1:0] in_setup_shift;
  wire [CE_ZC_ADDR_W-1:0] in_root_scaled;
  wire [CE_PIL_ADDR_W-1:0] in_setup_last;
  wire [2*CE_ZC_W-1:0] in_table_s1;
  wire [CE_NLANE*CE_PIL_WORD_W-1:0] in_word_s5;
  wire in_wr_a;
  wire in_wr_b;

  // Input buffer
  wire in_buf_in_ready;
  wire in_buf_valid;
  wire in_buf_ready;
  wire [IN_BUF_W-1:0] in_buf_word;
  wire [CE_AXIS_W-1:0] in_buf_data = in_buf_word[CE_AXIS_W-1:0];
  wire [CE_PIL_TUSER_W-1:0] in_buf_user = in_buf_word[CE_AXIS_W+:CE_PIL_TUSER_W];
  wire in_buf_last = in_buf_word[IN_BUF_W-1];

  // verilator lint_off UNUSEDSIGNAL
  // Ready and valid tell all the framer needs of the buffer
  wire [IN_BUF_ADDR_W:0] in_buf_level;
  // verilator lint_on UNUSEDSIGNAL

  // Ready and the buffer's push open one edge after the reset release, from
  // a flop so that no path runs from rst_n to the port
  reg in_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_live_q <= 1'b0;
    end else begin
      in_live_q <= 1'b1;
    end
  end

  bz_fifo #(
      .WIDTH (IN_BUF_W),
      .DEPTH (IN_BUF_DEPTH),
      .ADDR_W(IN_BUF_ADDR_W)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (s_pil_tvalid && in_live_q),
      .fifo_in_ready (in_buf_in_ready),
      .fifo_in_data  ({s_pil_tlast, s_pil_tuser, s_pil_tdata}),
      .fifo_out_valid(in_buf_valid),
      .fifo_out_ready(in_buf_ready),
      .fifo_out_data (in_buf_word),
      .fifo_level    (in_buf_level)
  );

  assign s_pil_tready = in_live_q && in_buf_in_ready;

  // First beat of a waiting packet
  assign in_pkt_tag = in_buf_user[CE_BLK_W+:CE_TAG_W];
  assign in_pkt_blk = in_buf_user[CE_BLK_W-1:0];
  assign in_tag_diff = in_pkt_tag - in_tag_q;
  assign in_pkt_behind = in_tag_diff[CE_TAG_W-1];
  assign in_pkt_ahead = !in_pkt_behind && (in_tag_diff != {CE_TAG_W{1'b0}});
  assign in_pkt_bad_blk = (in_pkt_blk[CE_BLK_W-1:1] != {(CE_BLK_W - 1) {1'b0}});
  assign in_pkt_b = in_pkt_blk[0];

  assign in_tok_free = !in_tok_valid_q && !in_tok_wait_q;
  assign in_ram_free = !in_ram_idft_q;

  assign in_fire = (in_state_q == IN_DATA) && in_buf_valid && in_tready_q;
  assign in_last_beat = (in_beat_q == in_last_beat_q);

  // Framer decisions
  always @(*) begin
    in_state_d = in_state_q;
    in_pop = 1'b0;
    in_take_a = 1'b0;
    in_take_b = 1'b0;
    in_erase_head = 1'b0;
    in_erase_slot = 1'b0;
    in_slot_end = 1'b0;
    in_slot_erased = 1'b0;
    in_slot_done = 1'b0;
    in_err_event = 1'b0;

    case (in_state_q)
      IN_HEAD: begin
        if (in_buf_valid) begin
          if (in_pkt_bad_blk || in_pkt_behind) begin
            // Between slots a discard also waits for the next descriptor
            if (in_blk_q || (in_desc_valid_q && in_tok_free)) begin
              in_state_d   = IN_DROP;
              in_err_event = 1'b1;
            end
          end else if (in_pkt_ahead) begin
            in_state_d   = IN_SKIP;
            in_err_event = 1'b1;
          end else if (!in_blk_q && !in_pkt_b) begin
            if (in_desc_valid_q && in_tok_free && in_ram_free) begin
              in_state_d = IN_DATA;
              in_pop = 1'b1;
              in_take_a = 1'b1;
            end
          end else if (!in_blk_q) begin
            // B without its A
            if (in_desc_valid_q && in_tok_free) begin
              in_state_d = IN_DROP;
              in_pop = 1'b1;
              in_erase_head = 1'b1;
              in_slot_end = 1'b1;
              in_err_event = 1'b1;
            end
          end else if (!in_pkt_b) begin
            // A again
            in_state_d   = IN_DROP;
            in_err_event = 1'b1;
          end else if (in_erased_q) begin
            in_state_d  = IN_DROP;
            in_slot_end = 1'b1;
          end else begin
            in_state_d = IN_DATA;
            in_take_b  = 1'b1;
          end
        end
      end

      IN_SKIP: begin
        if (in_tag_q == in_skip_tag_q) begin
          in_state_d = IN_HEAD;
        end else if (in_blk_q && in_erased_q) begin
          in_slot_end = 1'b1;
        end else if (in_blk_q) begin
          if (in_tok_free) begin
            in_erase_slot = 1'b1;
            in_slot_end   = 1'b1;
          end
        end else if (in_desc_valid_q && in_tok_free) begin
          in_pop = 1'b1;
          in_erase_head = 1'b1;
          in_slot_end = 1'b1;
        end
      end

      IN_DATA: begin
        if (in_fire) begin
          if (in_buf_last && in_last_beat) begin
            in_state_d   = IN_HEAD;
            in_slot_done = in_wr_blk_q;
            in_slot_end  = in_wr_blk_q;
          end else if (in_buf_last || in_last_beat) begin
            // Wrong length: a missing TLAST drops through the next one
            in_state_d = in_buf_last ? IN_HEAD : IN_DROP;
            in_erase_slot = 1'b1;
            in_slot_end = in_wr_blk_q;
            in_slot_erased = !in_wr_blk_q;
            in_err_event = 1'b1;
          end
        end
      end

      default: begin
        if (in_buf_valid && in_tready_q && in_buf_last) begin
          in_state_d = IN_HEAD;
        end
      end
    endcase
  end

  assign in_desc_pop = in_pop;

  // The framer sees the queue head through a flop, so that no path runs from
  // ctrl_desc_valid to in_desc_pop. The head changes only at a pop, so
  // ctrl_desc_rec still holds the head that the flop saw, and the flop stays
  // low for the cycle after a pop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_desc_valid_q <= 1'b0;
    end else begin
      in_desc_valid_q <= ctrl_desc_valid && !in_pop;
    end
  end

  // Framer state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state_q <= IN_HEAD;
      in_tready_q <= 1'b0;
      in_tag_q <= {CE_TAG_W{1'b0}};
      in_blk_q <= 1'b0;
      in_erased_q <= 1'b0;
      in_skip_tag_q <= {CE_TAG_W{1'b0}};
      in_err_q <= 1'b0;
    end else begin
      in_state_q <= in_state_d;
      in_tready_q <= (in_state_d == IN_DATA) || (in_state_d == IN_DROP);
      in_err_q <= in_err_event;
      if (in_state_q == IN_HEAD && in_buf_valid) begin
        in_skip_tag_q <= in_pkt_tag;
      end
      if (in_slot_end) begin
        in_tag_q <= in_tag_q + 1'b1;
        in_blk_q <= 1'b0;
        in_erased_q <= 1'b0;
      end else if (in_state_q == IN_DATA && in_state_d != IN_DATA && !in_wr_blk_q) begin
        in_blk_q <= 1'b1;
        in_erased_q <= in_slot_erased;
      end
    end
  end

  // The framer's ready comes from a flop, so it looks at the first beat of a
  // packet for one cycle before taking it. The input buffer hides that
  // cycle from the stream, which keeps TREADY high at line rate.
  assign in_buf_ready = in_tready_q;
  assign in_err_inc   = {{(IN_ERR_INC_W - 1) {1'b0}}, in_err_q};

  // Slot record and block set-up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot_rec_q <= {CE_REC_W{1'b0}};
    end else if (in_take_a) begin
      in_slot_rec_q <= ctrl_desc_rec;
    end
  end

  assign in_setup_ncode = in_blk_q ? in_slot_rec_q[CE_REC_NCODE_LSB+:IN_NCODE_W] :
                                     ctrl_desc_rec[CE_REC_NCODE_LSB+:IN_NCODE_W];
  assign in_setup_root = in_blk_q ? in_slot_rec_q[CE_REC_Q_LSB+:CE_Q_W] :
                                    ctrl_desc_rec[CE_REC_Q_LSB+:CE_Q_W];

  // Table steps are 256 / N per phase step
  always @(*) begin
    case (in_setup_ncode)
      CE_N64:  in_setup_shift = CE_N256 - CE_N64;
      CE_N128: in_setup_shift = CE_N256 - CE_N128;
      default: in_setup_shift = {IN_NCODE_W{1'b0}};
    endcase
  end

  assign in_root_scaled = in_setup_root << in_setup_shift;
  assign in_setup_last  = IN_BEATS_MAX >> in_setup_shift;

  // Beat counter and Zadoff-Chu phase: p(k+1) = p(k) + d(k), d(k+1) = d(k) + 2q,
  // all scaled to table steps so that the wrap at 2N is the wrap of the index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr_blk_q <= 1'b0;
      in_beat_q <= {CE_PIL_ADDR_W{1'b0}};
      in_last_beat_q <= IN_BEATS_MAX;
      in_zc_idx_q <= IN_ZC_ZERO;
      in_zc_delta_q <= IN_ZC_ZERO;
      in_zc_step_q <= IN_ZC_ZERO;
    end else if (in_take_a || in_take_b) begin
      in_wr_blk_q <= in_take_b;
      in_beat_q <= {CE_PIL_ADDR_W{1'b0}};
      in_last_beat_q <= in_setup_last;
      in_zc_idx_q <= IN_ZC_ZERO;
      in_zc_delta_q <= in_root_scaled;
      in_zc_step_q <= {in_root_scaled[CE_ZC_ADDR_W-2:0], 1'b0};
    end else if (in_fire) begin
      in_beat_q <= in_beat_q + 1'b1;
      if (in_beat_q[IN_GRP_W-1:0] == IN_LAST_GRP) begin
        in_zc_idx_q   <= in_zc_idx_q + in_zc_delta_q;
        in_zc_delta_q <= in_zc_delta_q + in_zc_step_q;
      end
    end
  end

  // Slot token and ownership
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tok_valid_q <= 1'b0;
      in_tok_wait_q  <= 1'b0;
      in_ram_idft_q  <= 1'b0;
    end else begin
      if (in_erase_head || in_erase_slot || in_done_s5) begin
        in_tok_valid_q <= 1'b1;
      end else if (idft_tok_ready) begin
        in_tok_valid_q <= 1'b0;
      end

      if (in_slot_done) begin
        in_tok_wait_q <= 1'b1;
      end else if (in_done_s5) begin
        in_tok_wait_q <= 1'b0;
      end

      if (in_tok_valid_q && idft_tok_ready && !in_tok_rec_q[CE_REC_ERASED_BIT]) begin
        in_ram_idft_q <= 1'b1;
      end else if (idft_pil_release) begin
        in_ram_idft_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tok_rec_q <= {CE_REC_W{1'b0}};
    end else if (in_erase_head) begin
      in_tok_rec_q <= ctrl_desc_rec | ({{(CE_REC_W - 1) {1'b0}}, 1'b1} << CE_REC_ERASED_BIT);
    end else if (in_erase_slot) begin
      in_tok_rec_q <= in_slot_rec_q | ({{(CE_REC_W - 1) {1'b0}}, 1'b1} << CE_REC_ERASED_BIT);
    end else if (in_done_s5) begin
      in_tok_rec_q <= in_slot_rec_q;
    end
  end

  assign in_tok_valid = in_tok_valid_q;
  assign in_tok_rec   = in_tok_rec_q;

  // Write pipeline markers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q  <= {(IN_LAT - 1) {1'b0}};
      in_wblk_q   <= {(IN_LAT - 1) {1'b0}};
      in_done_q   <= {(IN_LAT - 1) {1'b0}};
      in_valid_s5 <= 1'b0;
      in_wblk_s5  <= 1'b0;
      in_done_s5  <= 1'b0;
    end else begin
      in_valid_q  <= {in_valid_q[IN_LAT-2:1], in_fire};
      in_wblk_q   <= {in_wblk_q[IN_LAT-2:1], in_wr_blk_q};
      in_done_q   <= {in_done_q[IN_LAT-2:1], in_slot_done};
      in_valid_s5 <= in_valid_q[IN_LAT-1];
      in_wblk_s5  <= in_wblk_q[IN_LAT-1];
      in_done_s5  <= in_done_q[IN_LAT-1];
    end
  end

  always @(posedge clk) begin
    in_addr_s1 <= in_beat_q;
    in_addr_s2 <= in_addr_s1;
    in_addr_s3 <= in_addr_s2;
    in_addr_s4 <= in_addr_s3;
    in_addr_s5 <= in_addr_s4;
  end

  // Conjugate sequence table
  bz_ce_zc_rom u_zc_rom (
      .clk      (clk),
      .rom_rd_en(in_fire),
      .rom_addr (in_zc_idx_q),
      .rom_data (in_table_s1)
  );

  // Lanes and pilot RAM banks
  assign in_wr_a = in_valid_s5 && !in_wblk_s5;
  assign in_wr_b = in_valid_s5 && in_wblk_s5;

  genvar lane;
  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_lane
      bz_ce_in_lane u_lane (
          .clk        (clk),
          .lane_load  (in_fire),
          .lane_sample(in_buf_data[lane*CE_LANE_W+:CE_LANE_W]),
          .lane_table (in_table_s1),
          .lane_word  (in_word_s5[lane*CE_PIL_WORD_W+:CE_PIL_WORD_W])
      );

      bz_ram_sp #(
          .WIDTH (CE_PIL_WORD_W),
          .DEPTH (CE_PIL_DEPTH),
          .ADDR_W(CE_PIL_ADDR_W)
      ) u_ram_a (
          .clk      (clk),
          .ram_en   (in_wr_a || idft_pil_rd_en),
          .ram_we   (in_wr_a),
          .ram_addr (in_wr_a ? in_addr_s5 : idft_pil_rd_addr),
          .ram_wdata(in_word_s5[lane*CE_PIL_WORD_W+:CE_PIL_WORD_W]),
          .ram_rdata(in_pil_rd_a[lane*CE_PIL_WORD_W+:CE_PIL_WORD_W])
      );

      bz_ram_sp #(
          .WIDTH (CE_PIL_WORD_W),
          .DEPTH (CE_PIL_DEPTH),
          .ADDR_W(CE_PIL_ADDR_W)
      ) u_ram_b (
          .clk      (clk),
          .ram_en   (in_wr_b || idft_pil_rd_en),
          .ram_we   (in_wr_b),
          .ram_addr (in_wr_b ? in_addr_s5 : idft_pil_rd_addr),
          .ram_wdata(in_word_s5[lane*CE_PIL_WORD_W+:CE_PIL_WORD_W]),
          .ram_rdata(in_pil_rd_b[lane*CE_PIL_WORD_W+:CE_PIL_WORD_W])
      );
    end
  endgenerate

endmodule
