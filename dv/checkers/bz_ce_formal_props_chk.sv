// Simulation copies of the estimator's formal properties in dv/formal

// Field limits of a queued record
package bz_ce_formal_pkg;

  `include "bz_ce_defs.vh"
  `include "bz_ce_regs.vh"

  function automatic logic in_range(input logic [CE_REC_W-1:0] rec);
    logic [1:0] ncode;
    logic [CE_L_W-1:0] len;
    logic [CE_M_W-1:0] noise_m;
    logic [CE_Q_W-1:0] root;
    ncode = rec[CE_REC_NCODE_LSB+:2];
    len = rec[CE_REC_L_LSB+:CE_L_W];
    noise_m = rec[CE_REC_M_LSB+:CE_M_W];
    root = rec[CE_REC_Q_LSB+:CE_Q_W];
    return ncode <= CE_N256 && len != 0 && 9'(len) <= (9'd12 << ncode) &&
        noise_m <= CE_M_W'(CE_M_MAX) && 9'(len) + (9'd1 << noise_m) <= (9'd16 << ncode) &&
        root[0] && 10'(root) < (10'd128 << ncode);
  endfunction

endpackage

// Descriptor queue and status FIFO
module bz_ce_formal_ctrl_chk
  import bz_ce_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic [CE_APB_ADDR_W-1:0] paddr,
    input logic [CE_APB_DATA_W-1:0] prdata,
    input logic [CE_APB_DATA_W-1:0] ctrl_rd_data,
    input logic ctrl_push_ok,
    input logic [CE_REC_W-1:0] ctrl_push_rec,
    input logic [CE_TAG_W-1:0] ctrl_tag_q,
    input logic ctrl_desc_valid,
    input logic [CE_REC_W-1:0] ctrl_desc_rec,
    input logic in_desc_pop,
    input logic noise_stat_push,
    input logic [CE_STAT_W-1:0] noise_stat_data,
    input logic ctrl_stat_pop,
    input logic [CE_F_LEVEL_W-1:0] ctrl_stat_level_q
);

  logic [CE_REC_W-1:0] desc_shadow[$];
  logic [CE_STAT_W-1:0] stat_shadow[$];
  logic [CE_APB_DATA_W-1:0] stat_word;

  // Records and status entries as pushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_shadow.delete();
      stat_shadow.delete();
    end else begin
      if (ctrl_desc_valid && in_desc_pop && desc_shadow.size() != 0) begin
        void'(desc_shadow.pop_front());
      end
      if (ctrl_push_ok) begin
        desc_shadow.push_back(ctrl_push_rec);
      end
      if (ctrl_stat_pop && stat_shadow.size() != 0) begin
        void'(stat_shadow.pop_front());
      end
      if (noise_stat_push) begin
        stat_shadow.push_back(noise_stat_data);
      end
    end
  end

  // STATUS word expected from the oldest entry
  always_comb begin
    stat_word = '0;
    if (stat_shadow.size() != 0) begin
      stat_word[CE_F_STAT_NV_LSB+:CE_NV_W] = stat_shadow[0][CE_NV_W-1:0];
      stat_word[CE_F_STAT_TAG_LSB+:CE_TAG_W] = stat_shadow[0][CE_NV_W+:CE_TAG_W];
      stat_word[CE_F_STAT_ERASED_BIT] = stat_shadow[0][CE_STAT_W-1];
      stat_word[CE_F_STAT_LEVEL_LSB+:CE_F_LEVEL_W] = CE_F_LEVEL_W'(stat_shadow.size());
      stat_word[CE_F_STAT_VALID_BIT] = 1'b1;
    end
  end

  // Pushed tag
  a_q_push_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_push_ok |-> ctrl_push_rec[CE_REC_TAG_LSB+:CE_TAG_W] == ctrl_tag_q);

  // Whole records leave in push order
  a_q_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_desc_valid |-> desc_shadow.size() != 0 && ctrl_desc_rec == desc_shadow[0]);

  a_q_rec_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_desc_valid == (desc_shadow.size() != 0));

  a_q_head_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_desc_valid |-> in_range(ctrl_desc_rec));

  // STATUS fields of a FIFO that is not empty
  a_s_read_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      paddr == CE_R_STATUS && ctrl_stat_level_q != '0 |-> ctrl_rd_data == stat_word);

  a_s_read_prdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable && !pwrite && paddr == CE_R_STATUS && ctrl_stat_level_q != '0 ##1
      psel && penable && pready |-> prdata == $past(
      stat_word
  ));

endmodule

// Ingress token
module bz_ce_formal_in_chk
  import bz_ce_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_tok_valid,
    input logic [CE_REC_W-1:0] in_tok_rec
);

  a_n_tok_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_tok_valid |-> in_range(in_tok_rec));

endmodule

// IDFT offer against the tap RAM holder
module bz_ce_formal_idft_chk
  import bz_ce_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_tok_valid,
    input logic idft_tok_ready,
    input logic idft_tok_valid,
    input logic dft_tok_ready,
    input logic dft_tap_release,
    input logic idft_tap_wr_en,
    input logic idft_noise_valid
);

  logic phase_q;
  logic tap_at_dft_q;

  // The slot from the take to the hand-over, the tap RAM at the DFT to its release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      tap_at_dft_q <= 1'b0;
    end else begin
      if (in_tok_valid && idft_tok_ready) begin
        phase_q <= 1'b1;
      end else if (idft_tok_valid && dft_tok_ready) begin
        phase_q <= 1'b0;
      end
      if (idft_tok_valid && dft_tok_ready) begin
        tap_at_dft_q <= 1'b1;
      end else if (dft_tap_release) begin
        tap_at_dft_q <= 1'b0;
      end
    end
  end

  a_i_offer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) idft_tok_valid |-> phase_q && !tap_at_dft_q);

  a_i_offer_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tok_valid |-> !idft_tap_wr_en && !idft_noise_valid);

endmodule

// DFT offer against the output RAM holder
module bz_ce_formal_dft_chk
  import bz_ce_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic idft_tok_valid,
    input logic dft_tok_ready,
    input logic dft_tok_valid,
    input logic out_tok_ready,
    input logic out_ram_release
);

  logic slot_q;
  logic oram_q;

  // The slot from the take to the hand-over, the output RAM to its release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
      oram_q <= 1'b0;
    end else begin
      if (idft_tok_valid && dft_tok_ready) begin
        slot_q <= 1'b1;
      end else if (dft_tok_valid && out_tok_ready) begin
        slot_q <= 1'b0;
      end
      if (dft_tok_valid && out_tok_ready) begin
        oram_q <= 1'b1;
      end else if (out_ram_release) begin
        oram_q <= 1'b0;
      end
    end
  end

  a_d_offer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dft_tok_valid |-> slot_q && !oram_q);

endmodule

// Output unit packet ends
module bz_ce_formal_out_chk
  import bz_ce_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dft_tok_valid,
    input logic out_tok_ready,
    input logic m_chn_tvalid,
    input logic m_chn_tready,
    input logic m_chn_tlast,
    input logic out_busy_q,
    input logic out_erase_q,
    input logic out_rd_q,
    input logic out_rd_last_q,
    input logic out_rd_q2,
    input logic out_rd_last_q2,
    input logic out_skid_push,
    input logic out_skid_in_last,
    input logic out_skid_out_valid,
    input logic out_load
);

  int   owed_q;
  logic skid_last  [$];
  int   skid_lasts;
  int   held;

  // Tokens taken less packet ends sent, and the last flags in the skid FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 0;
      skid_last.delete();
    end else begin
      owed_q <= owed_q + int'(dft_tok_valid && out_tok_ready) -
          int'(m_chn_tvalid && m_chn_tready && m_chn_tlast);
      if (out_skid_out_valid && out_load && skid_last.size() != 0) begin
        void'(skid_last.pop_front());
      end
      if (out_skid_push) begin
        skid_last.push_back(out_skid_in_last);
      end
    end
  end

  // Packet ends held in the sequencer, the read stages, the skid FIFO and the
  // channel register
  always_comb begin
    skid_lasts = 0;
    foreach (skid_last[i]) skid_lasts += int'(skid_last[i]);
    held = int'(out_busy_q || out_erase_q) + int'(out_rd_q && out_rd_last_q) +
        int'(out_rd_q2 && out_rd_last_q2) + skid_lasts + int'(m_chn_tvalid && m_chn_tlast);
  end

  a_o_owed_positive :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q >= 0);

  a_o_packets :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q == held);

  a_o_one_token :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_busy_q && out_erase_q));

endmodule

// Transform lane framing, every lane of both phases
module bz_ce_formal_lane_chk
  import bz_ce_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] fft_ncode,
    input logic fft_in_valid,
    input logic fft_in_first,
    input logic fft_out_valid,
    input logic fft_out_first,
    input logic [CE_IDX_W-1:0] fft_out_index
);

  localparam integer DELAY = CE_FFT_LAT_256;

  // Input framing k cycles back sits at index k
  logic [DELAY:1] valid_q;
  logic [DELAY:1] first_q;
  logic [1:0] ncode_q[1:DELAY];
  logic [CE_IDX_W-1:0] pos_q[1:DELAY];
  logic [CE_IDX_W-1:0] in_pos_q;
  logic [CE_IDX_W-1:0] in_pos;

  logic expect_valid;
  logic expect_first;
  logic [CE_IDX_W-1:0] expect_index;

  assign in_pos = fft_in_first ? '0 : in_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      first_q  <= '0;
      in_pos_q <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-1:1], fft_in_valid};
      first_q <= {first_q[DELAY-1:1], fft_in_valid && fft_in_first};
      if (fft_in_valid) begin
        in_pos_q <= in_pos + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    ncode_q[1] <= fft_ncode;
    pos_q[1]   <= in_pos;
    for (int k = 2; k <= DELAY; k++) begin
      ncode_q[k] <= ncode_q[k-1];
      pos_q[k]   <= pos_q[k-1];
    end
  end

  // Output framing due now, at the latency of the N each sample came in with
  always_comb begin
    expect_valid = 1'b0;
    expect_first = 1'b0;
    expect_index = '0;
    if (valid_q[CE_FFT_LAT_64] && ncode_q[CE_FFT_LAT_64] == CE_N64) begin
      expect_valid = 1'b1;
      expect_first = first_q[CE_FFT_LAT_64];
      expect_index = pos_q[CE_FFT_LAT_64];
    end
    if (valid_q[CE_FFT_LAT_128] && ncode_q[CE_FFT_LAT_128] == CE_N128) begin
      expect_valid = 1'b1;
      expect_first = first_q[CE_FFT_LAT_128];
      expect_index = pos_q[CE_FFT_LAT_128];
    end
    if (valid_q[CE_FFT_LAT_256] && ncode_q[CE_FFT_LAT_256] == CE_N256) begin
      expect_valid = 1'b1;
      expect_first = first_q[CE_FFT_LAT_256];
      expect_index = pos_q[CE_FFT_LAT_256];
    end
  end

  a_x_lane_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fft_out_valid == expect_valid);

  a_x_lane_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid |-> fft_out_first == expect_first);

  a_x_lane_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid |-> fft_out_index == expect_index);

endmodule

bind bz_ce_ctrl bz_ce_formal_ctrl_chk u_formal_ctrl_chk (.*);

bind bz_ce_in bz_ce_formal_in_chk u_formal_in_chk (.*);

bind bz_ce_idft bz_ce_formal_idft_chk u_formal_idft_chk (.*);

bind bz_ce_dft bz_ce_formal_dft_chk u_formal_dft_chk (.*);

bind bz_ce_out bz_ce_formal_out_chk u_formal_out_chk (
    .*,
    .out_skid_in_last(out_skid_in_data[SKID_W-1])
);

bind bz_ce_fft bz_ce_formal_lane_chk u_formal_lane_chk (.*);
