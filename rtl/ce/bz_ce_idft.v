// IDFT phase. We take a slot from the ingress once the tap RAM is back from
// the DFT and the status FIFO has room, then read S and D of every antenna
// group from the two pilot RAMs in bit-reversed order into eight inverse
// lanes, 16 frames per lane back to back. The natural-order taps are rounded
// and either written to the tap RAM or squared for the noise unit, and the
// token goes on to the DFT once the noise unit holds the slot's level.
module bz_ce_idft (
    clk,
    rst_n,
    in_tok_valid,
    in_tok_rec,
    idft_tok_ready,
    ctrl_stat_room,
    idft_pil_rd_en,
    idft_pil_rd_addr,
    in_pil_rd_a,
    in_pil_rd_b,
    idft_pil_release,
    idft_tap_wr_en,
    idft_tap_wr_addr,
    idft_tap_wr_data,
    dft_tap_release,
    idft_noise_start,
    idft_noise_rec,
    idft_noise_valid,
    idft_noise_power,
    idft_noise_last,
    noise_level_valid,
    idft_tok_valid,
    idft_tok_rec,
    dft_tok_ready
);
  `include "bz_ce_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_tok_valid;
  input wire [CE_REC_W-1:0] in_tok_rec;
  output wire idft_tok_ready;
  input wire ctrl_stat_room;
  output reg idft_pil_rd_en;
  output reg [CE_PIL_ADDR_W-1:0] idft_pil_rd_addr;
  input wire [CE_NLANE*CE_PIL_WORD_W-1:0] in_pil_rd_a;
  input wire [CE_NLANE*CE_PIL_WORD_W-1:0] in_pil_rd_b;
  output reg idft_pil_release;
  output reg idft_tap_wr_en;
  output reg [CE_TAP_ADDR_W-1:0] idft_tap_wr_addr;
  output reg [CE_NLANE*CE_TAP_WORD_W-1:0] idft_tap_wr_data;
  input wire dft_tap_release;
  output reg idft_noise_start;
  output wire [CE_REC_W-1:0] idft_noise_rec;
  output reg idft_noise_valid;
  output reg [CE_NLANE*CE_POW_W-1:0] idft_noise_power;
  output reg idft_noise_last;
  input wire noise_level_valid;
  output wire idft_tok_valid;
  output wire [CE_REC_W-1:0] idft_tok_rec;
  input wire dft_tok_ready;

  localparam integer FRAME_W = 4;
  localparam integer GROUP_W = 3;
  localparam integer ROW_W = 6;
  localparam integer OFFSET_W = 6;
  localparam integer SUM_W = CE_PIL_PROD_W + 1;
  localparam integer SQ_W = 2 * CE_TAP_W;
  localparam integer RND_W = CE_TAP_W + 1;
  localparam integer TAP_SHIFT = CE_XF_W - CE_TAP_W;
  localparam [FRAME_W-1:0] LAST_FRAME = 4'd15;
  localparam [CE_IDX_W-1:0] LAST_T_64 = 63;
  localparam [CE_IDX_W-1:0] LAST_T_128 = 127;
  localparam [CE_IDX_W-1:0] LAST_T_256 = 255;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ERASE = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_OFFER = 3'd4;

  // Pilot RAM address of input position i: 8 bitrev_n(i) + g
  function [CE_PIL_ADDR_W-1:0] idft_pil_addr;
    input [CE_IDX_W-1:0] position;
    input [GROUP_W-1:0] group;
    input [1:0] ncode;
    reg [CE_IDX_W-1:0] reversed;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < CE_IDX_W; bit_index = bit_index + 1) begin
        reversed[bit_index] = position[CE_IDX_W-1-bit_index];
      end
      case (ncode)
        CE_N64:  idft_pil_addr = {2'b00, reversed[CE_IDX_W-1:2], group};
        CE_N128: idft_pil_addr = {1'b0, reversed[CE_IDX_W-1:1], group};
        default: idft_pil_addr = {reversed, group};
      endcase
    end
  endfunction

  // A +- B of one part, times 8 into Q16.5
  function [CE_XF_W-1:0] idft_pil_combine;
    input [CE_PIL_PROD_W-1:0] part_a;
    input [CE_PIL_PROD_W-1:0] part_b;
    input diff;
    reg [SUM_W-1:0] sum;
    begin
      if (diff) begin
        sum = {part_a[CE_PIL_PROD_W-1], part_a} - {part_b[CE_PIL_PROD_W-1], part_b};
      end else begin
        sum = {part_a[CE_PIL_PROD_W-1], part_a} + {part_b[CE_PIL_PROD_W-1], part_b};
      end
      idft_pil_combine = {sum, {(CE_XF_W - SUM_W) {1'b0}}};
    end
  endfunction

  // rnd(x, 3) of one part, then saturation to 19 bits
  function [CE_TAP_W-1:0] idft_round_sat;
    input [CE_XF_W-1:0] part;
    reg [RND_W-1:0] rounded;
    begin
      rounded = {part[CE_XF_W-1], part[CE_XF_W-1:TAP_SHIFT]} +
          {{(RND_W - 1) {1'b0}}, part[TAP_SHIFT-1]};
      if (rounded[RND_W-1] != rounded[RND_W-2]) begin
        idft_round_sat = {rounded[RND_W-1], {(CE_TAP_W - 1) {!rounded[RND_W-1]}}};
      end else begin
        idft_round_sat = rounded[CE_TAP_W-1:0];
      end
    end
  endfunction

  genvar lane;

  // Slot state and token
  reg [2:0] idft_state_q;
  reg [CE_REC_W-1:0] idft_rec_q;
  reg idft_tap_owned_q;
  reg [1:0] idft_ncode_q;
  reg [CE_IDX_W-1:0] idft_last_t_q;
  reg [CE_L_W-1:0] idft_len_q;
  reg [CE_L_W:0] idft_noise_end_q;
  reg idft_last_s6;
  reg idft_stat_room_q;

  wire idft_take = in_tok_valid && idft_tok_ready;
  wire idft_take_erased = idft_take && in_tok_rec[CE_REC_ERASED_BIT];
  wire idft_hand = idft_tok_valid && dft_tok_ready;

  wire [1:0] idft_in_ncode = in_tok_rec[CE_REC_NCODE_LSB+:2];
  wire [CE_L_W-1:0] idft_in_len = in_tok_rec[CE_REC_L_LSB+:CE_L_W];
  wire [CE_M_W-1:0] idft_in_m = in_tok_rec[CE_REC_M_LSB+:CE_M_W];

  // The status FIFO's room comes from a flop, so that no path runs from
  // ctrl_stat_room to idft_tok_ready. The room seen is a cycle old, which is
  // safe: the slot before pushes its entry two cycles before the phase is
  // idle again, and a pop only adds room.
  assign idft_tok_ready = (idft_state_q == ST_IDLE) && !idft_tap_owned_q && idft_stat_room_q;
  assign idft_tok_valid = (idft_state_q == ST_OFFER);
  assign idft_tok_rec   = idft_rec_q;
  assign idft_noise_rec = idft_rec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_state_q <= ST_IDLE;
      idft_tap_owned_q <= 1'b0;
      idft_noise_start <= 1'b0;
      idft_ncode_q <= CE_N64;
      idft_stat_room_q <= 1'b0;
    end else begin
      idft_noise_start <= idft_take;
      idft_stat_room_q <= ctrl_stat_room;

      if (idft_take) begin
        idft_tap_owned_q <= 1'b1;
      end else if (dft_tap_release) begin
        idft_tap_owned_q <= 1'b0;
      end

      // The lanes are empty whenever a token can be taken
      if (idft_take && !idft_take_erased) begin
        idft_ncode_q <= idft_in_ncode;
      end

      case (idft_state_q)
        ST_IDLE: begin
          if (idft_take_erased) begin
            idft_state_q <= ST_ERASE;
          end else if (idft_take) begin
            idft_state_q <= ST_RUN;
          end
        end
        ST_ERASE: idft_state_q <= ST_WAIT;
        ST_RUN: begin
          if (idft_last_s6) begin
            idft_state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (noise_level_valid) begin
            idft_state_q <= ST_OFFER;
          end
        end
        ST_OFFER: begin
          if (idft_hand) begin
            idft_state_q <= ST_IDLE;
          end
        end
        default:  idft_state_q <= ST_IDLE;
      endcase
    end
  end

  // Slot fields, held for the whole phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_rec_q <= {CE_REC_W{1'b0}};
      idft_len_q <= {CE_L_W{1'b0}};
      idft_noise_end_q <= {(CE_L_W + 1) {1'b0}};
      idft_last_t_q <= LAST_T_64;
    end else if (idft_take) begin
      idft_rec_q <= in_tok_rec;
      idft_len_q <= idft_in_len;
      idft_noise_end_q <= {1'b0, idft_in_len} + ({{CE_L_W{1'b0}}, 1'b1} << idft_in_m);
      case (idft_in_ncode)
        CE_N64:  idft_last_t_q <= LAST_T_64;
        CE_N128: idft_last_t_q <= LAST_T_128;
        default: idft_last_t_q <= LAST_T_256;
      endcase
    end
  end

  // Pilot reads: frame f = 2g + c, N reads each
  reg idft_rd_busy_q;
  reg [CE_IDX_W-1:0] idft_rd_pos_q;
  reg [FRAME_W-1:0] idft_rd_frame_q;
  reg idft_rd_first_q;
  reg idft_rd_diff_q;
  reg idft_rd_last_q;
  wire idft_rd_frame_end = (idft_rd_pos_q == idft_last_t_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_rd_busy_q   <= 1'b0;
      idft_pil_rd_en   <= 1'b0;
      idft_rd_last_q   <= 1'b0;
      idft_pil_release <= 1'b0;
    end else begin
      idft_pil_rd_en   <= idft_rd_busy_q;
      idft_rd_last_q   <= idft_rd_busy_q && idft_rd_frame_end && (idft_rd_frame_q == LAST_FRAME);
      idft_pil_release <= idft_rd_last_q;
      if (idft_take && !idft_take_erased) begin
        idft_rd_busy_q <= 1'b1;
      end else if (idft_rd_busy_q && idft_rd_frame_end && (idft_rd_frame_q == LAST_FRAME)) begin
        idft_rd_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_rd_pos_q <= {CE_IDX_W{1'b0}};
      idft_rd_frame_q <= {FRAME_W{1'b0}};
      idft_rd_first_q <= 1'b0;
      idft_rd_diff_q <= 1'b0;
    end else begin
      if (idft_take) begin
        idft_rd_pos_q   <= {CE_IDX_W{1'b0}};
        idft_rd_frame_q <= {FRAME_W{1'b0}};
      end else if (idft_rd_busy_q) begin
        idft_rd_pos_q <= idft_rd_frame_end ? {CE_IDX_W{1'b0}} : idft_rd_pos_q + 1'b1;
        if (idft_rd_frame_end) begin
          idft_rd_frame_q <= idft_rd_frame_q + 1'b1;
        end
      end
      idft_rd_first_q <= (idft_rd_pos_q == {CE_IDX_W{1'b0}});
      idft_rd_diff_q  <= idft_rd_frame_q[0];
    end
  end

  always @(posedge clk) begin
    idft_pil_rd_addr <= idft_pil_addr(idft_rd_pos_q, idft_rd_frame_q[FRAME_W-1:1], idft_ncode_q);
  end

  // Read data, then S or D into the lanes
  reg idft_rd_data_q;
  reg idft_rd_data_first_q;
  reg idft_rd_data_diff_q;
  reg idft_valid_s1;
  reg idft_first_s1;
  reg idft_diff_s1;
  reg [CE_NLANE*CE_PIL_WORD_W-1:0] idft_pil_a_s1;
  reg [CE_NLANE*CE_PIL_WORD_W-1:0] idft_pil_b_s1;
  reg idft_fft_valid_s2;
  reg idft_fft_first_s2;
  reg [CE_NLANE*CE_XF_CPLX_W-1:0] idft_fft_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_rd_data_q <= 1'b0;
      idft_rd_data_first_q <= 1'b0;
      idft_rd_data_diff_q <= 1'b0;
      idft_valid_s1 <= 1'b0;
      idft_first_s1 <= 1'b0;
      idft_diff_s1 <= 1'b0;
      idft_fft_valid_s2 <= 1'b0;
      idft_fft_first_s2 <= 1'b0;
    end else begin
      idft_rd_data_q <= idft_pil_rd_en;
      idft_rd_data_first_q <= idft_rd_first_q;
      idft_rd_data_diff_q <= idft_rd_diff_q;
      idft_valid_s1 <= idft_rd_data_q;
      idft_first_s1 <= idft_rd_data_first_q;
      idft_diff_s1 <= idft_rd_data_diff_q;
      idft_fft_valid_s2 <= idft_valid_s1;
      idft_fft_first_s2 <= idft_valid_s1 && idft_first_s1;
    end
  end

  always @(posedge clk) begin
    if (idft_rd_data_q) begin
      idft_pil_a_s1 <= in_pil_rd_a;
      idft_pil_b_s1 <= in_pil_rd_b;
    end
  end

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_combine
      localparam integer WORD_LSB = lane * CE_PIL_WORD_W;
      localparam integer XF_LSB = lane * CE_XF_CPLX_W;

      always @(posedge clk) begin
        idft_fft_data_s2[XF_LSB+:CE_XF_W] <= idft_pil_combine(
            idft_pil_a_s1[WORD_LSB+:CE_PIL_PROD_W],
            idft_pil_b_s1[WORD_LSB+:CE_PIL_PROD_W],
            idft_diff_s1
        );
        idft_fft_data_s2[XF_LSB+CE_XF_W+:CE_XF_W] <= idft_pil_combine(
            idft_pil_a_s1[WORD_LSB+CE_PIL_PROD_W+:CE_PIL_PROD_W],
            idft_pil_b_s1[WORD_LSB+CE_PIL_PROD_W+:CE_PIL_PROD_W],
            idft_diff_s1
        );
      end
    end
  endgenerate

  // Inverse lanes
  // Every lane sees the same flags, so we use lane 0's output flags for all.
  // The checker compares the other lanes with them.
  // verilator lint_off UNUSEDSIGNAL
  wire [CE_NLANE-1:0] idft_lane_valid;
  wire [CE_NLANE-1:0] idft_lane_first;
  wire [CE_NLANE*CE_IDX_W-1:0] idft_lane_index;
  // verilator lint_on UNUSEDSIGNAL
  wire [CE_NLANE*CE_XF_CPLX_W-1:0] idft_lane_data;

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_lane
      bz_ce_fft #(
          .INVERSE(1)
      ) u_fft (
          .clk          (clk),
          .rst_n        (rst_n),
          .fft_ncode    (idft_ncode_q),
          .fft_in_valid (idft_fft_valid_s2),
          .fft_in_first (idft_fft_first_s2),
          .fft_in_data  (idft_fft_data_s2[lane*CE_XF_CPLX_W+:CE_XF_CPLX_W]),
          .fft_out_valid(idft_lane_valid[lane]),
          .fft_out_first(idft_lane_first[lane]),
          .fft_out_data (idft_lane_data[lane*CE_XF_CPLX_W+:CE_XF_CPLX_W]),
          .fft_out_index(idft_lane_index[lane*CE_IDX_W+:CE_IDX_W])
      );
    end
  endgenerate

  // Lane outputs and their frame
  reg idft_valid_s3;
  reg [CE_IDX_W-1:0] idft_index_s3;
  reg [FRAME_W-1:0] idft_frame_s3;
  reg [FRAME_W-1:0] idft_out_frame_q;
  reg [CE_NLANE*CE_XF_CPLX_W-1:0] idft_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_valid_s3 <= 1'b0;
      idft_out_frame_q <= {FRAME_W{1'b0}};
      idft_frame_s3 <= {FRAME_W{1'b0}};
      idft_index_s3 <= {CE_IDX_W{1'b0}};
    end else begin
      idft_valid_s3 <= idft_lane_valid[0];
      if (idft_take) begin
        idft_out_frame_q <= {FRAME_W{1'b0}};
      end else if (idft_lane_valid[0] && idft_lane_first[0]) begin
        idft_out_frame_q <= idft_out_frame_q + 1'b1;
      end
      if (idft_lane_valid[0] && idft_lane_first[0]) begin
        idft_frame_s3 <= idft_out_frame_q;
      end
      if (idft_lane_valid[0]) begin
        idft_index_s3 <= idft_lane_index[CE_IDX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (idft_lane_valid[0]) begin
      idft_data_s3 <= idft_lane_data;
    end
  end

  // Taps: window and offset of t = index, then keep or noise
  reg idft_keep_s4;
  reg idft_noise_s4;
  reg idft_last_s4;
  reg [ROW_W-1:0] idft_row_s4;
  reg [OFFSET_W-1:0] idft_offset_s4;
  reg [CE_NLANE*CE_TAP_WORD_W-1:0] idft_tap_s4;
  reg [1:0] idft_window_s3;
  reg [OFFSET_W-1:0] idft_offset_s3;

  always @(*) begin
    case (idft_ncode_q)
      CE_N64: begin
        idft_window_s3 = idft_index_s3[5:4];
        idft_offset_s3 = {2'b00, idft_index_s3[3:0]};
      end
      CE_N128: begin
        idft_window_s3 = idft_index_s3[6:5];
        idft_offset_s3 = {1'b0, idft_index_s3[4:0]};
      end
      default: begin
        idft_window_s3 = idft_index_s3[7:6];
        idft_offset_s3 = idft_index_s3[5:0];
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_keep_s4  <= 1'b0;
      idft_noise_s4 <= 1'b0;
      idft_last_s4  <= 1'b0;
    end else begin
      idft_keep_s4 <= idft_valid_s3 && (idft_offset_s3 < idft_len_q);
      idft_noise_s4 <= idft_valid_s3 && (idft_offset_s3 >= idft_len_q) &&
          ({1'b0, idft_offset_s3} < idft_noise_end_q);
      idft_last_s4 <= idft_valid_s3 && (idft_frame_s3 == LAST_FRAME) &&
          (idft_index_s3 == idft_last_t_q);
    end
  end

  always @(posedge clk) begin
    idft_row_s4 <= {idft_frame_s3, idft_window_s3};
    idft_offset_s4 <= idft_offset_s3;
  end

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_round
      localparam integer XF_LSB = lane * CE_XF_CPLX_W;
      localparam integer TAP_LSB = lane * CE_TAP_WORD_W;

      always @(posedge clk) begin
        idft_tap_s4[TAP_LSB+:CE_TAP_W] <= idft_round_sat(idft_data_s3[XF_LSB+:CE_XF_W]);
        idft_tap_s4[TAP_LSB+CE_TAP_W+:CE_TAP_W] <= idft_round_sat(
            idft_data_s3[XF_LSB+CE_XF_W+:CE_XF_W]
        );
      end
    end
  endgenerate

  // Kept taps to the tap RAM at (8g + u) * 48 + o
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_tap_wr_en <= 1'b0;
    end else begin
      idft_tap_wr_en <= idft_keep_s4;
    end
  end

  always @(posedge clk) begin
    if (idft_keep_s4) begin
      idft_tap_wr_addr <= {1'b0, idft_row_s4, 5'b00000} + {2'b00, idft_row_s4, 4'b0000} +
          {{(CE_TAP_ADDR_W - OFFSET_W) {1'b0}}, idft_offset_s4};
      idft_tap_wr_data <= idft_tap_s4;
    end
  end

  // Noise taps: re^2 and im^2 in their own stage, then the power
  reg idft_noise_s5;
  reg idft_noise_s6;
  reg idft_last_s5;
  wire [CE_NLANE*SQ_W-1:0] idft_sq_re_s6;
  wire [CE_NLANE*SQ_W-1:0] idft_sq_im_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_noise_s5 <= 1'b0;
      idft_noise_s6 <= 1'b0;
      idft_last_s5 <= 1'b0;
      idft_last_s6 <= 1'b0;
      idft_noise_valid <= 1'b0;
      idft_noise_last <= 1'b0;
    end else begin
      idft_noise_s5 <= idft_noise_s4;
      idft_noise_s6 <= idft_noise_s5;
      idft_last_s5 <= idft_last_s4;
      idft_last_s6 <= idft_last_s5;
      idft_noise_valid <= idft_noise_s6;
      idft_noise_last <= idft_last_s6 || (idft_state_q == ST_ERASE);
    end
  end

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_power
      localparam integer TAP_LSB = lane * CE_TAP_WORD_W;
      localparam integer SQ_LSB = lane * SQ_W;

      // Squares: operand registers of their own, then the product stage
      (* keep *) reg signed [CE_TAP_W-1:0] idft_sq_re_in_s5;
      (* keep *) reg signed [CE_TAP_W-1:0] idft_sq_im_in_s5;
      reg [SQ_W-1:0] idft_sq_re_q;
      reg [SQ_W-1:0] idft_sq_im_q;

      always @(posedge clk) begin
        if (idft_noise_s4) begin
          idft_sq_re_in_s5 <= idft_tap_s4[TAP_LSB+:CE_TAP_W];
          idft_sq_im_in_s5 <= idft_tap_s4[TAP_LSB+CE_TAP_W+:CE_TAP_W];
        end
        if (idft_noise_s5) begin
          idft_sq_re_q <= idft_sq_re_in_s5 * idft_sq_re_in_s5;
          idft_sq_im_q <= idft_sq_im_in_s5 * idft_sq_im_in_s5;
        end
      end

      assign idft_sq_re_s6[SQ_LSB+:SQ_W] = idft_sq_re_q;
      assign idft_sq_im_s6[SQ_LSB+:SQ_W] = idft_sq_im_q;

      // Both squares are at most 2^36, so the sum fits 38 bits unsigned
      always @(posedge clk) begin
        if (idft_noise_s6) begin
          idft_noise_power[lane*CE_POW_W+:CE_POW_W] <= idft_sq_re_s6[SQ_LSB+:SQ_W] +
              idft_sq_im_s6[SQ_LSB+:SQ_W];
        end
      end
    end
  endgenerate

endmodule
