// Channel estimator top: reset synchronizer and unit wiring.
// A slot moves through four phases as a token (ingress, IDFT with the noise
// estimate, DFT, output), and each memory between two phases belongs to
// exactly one slot at a time. The release pulses hand a memory back to the
// phase that writes it.
module bz_ce_top (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    s_pil_tvalid,
    s_pil_tready,
    s_pil_tdata,
    s_pil_tuser,
    s_pil_tlast,
    m_chn_tvalid,
    m_chn_tready,
    m_chn_tdata,
    m_chn_tuser,
    m_chn_tlast
);
  `include "bz_ce_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  input wire s_pil_tvalid;
  output wire s_pil_tready;
  input wire [CE_AXIS_W-1:0] s_pil_tdata;
  input wire [CE_PIL_TUSER_W-1:0] s_pil_tuser;
  input wire s_pil_tlast;
  output wire m_chn_tvalid;
  input wire m_chn_tready;
  output wire [CE_AXIS_W-1:0] m_chn_tdata;
  output wire [CE_CHN_TUSER_W-1:0] m_chn_tuser;
  output wire m_chn_tlast;

  wire rst_sync_n;

  // Control and queue
  wire ctrl_desc_valid;
  wire [CE_REC_W-1:0] ctrl_desc_rec;
  wire in_desc_pop;
  wire ctrl_stat_room;
  wire noise_stat_push;
  wire [CE_STAT_W-1:0] noise_stat_data;
  wire [1:0] in_err_inc;
  wire [CE_NUSR*CE_SAT_INC_W-1:0] dft_sat_inc;
  wire out_slot_done;

  // Ingress to IDFT
  wire in_tok_valid;
  wire [CE_REC_W-1:0] in_tok_rec;
  wire idft_tok_ready;
  wire idft_pil_rd_en;
  wire [CE_PIL_ADDR_W-1:0] idft_pil_rd_addr;
  wire [CE_NLANE*CE_PIL_WORD_W-1:0] in_pil_rd_a;
  wire [CE_NLANE*CE_PIL_WORD_W-1:0] in_pil_rd_b;
  wire idft_pil_release;

  // IDFT to noise and DFT
  wire idft_noise_start;
  wire [CE_REC_W-1:0] idft_noise_rec;
  wire idft_noise_valid;
  wire [CE_NLANE*CE_POW_W-1:0] idft_noise_power;
  wire idft_noise_last;
  wire [CE_LEVEL_W-1:0] noise_level;
  wire noise_level_valid;
  wire idft_tap_wr_en;
  wire [CE_TAP_ADDR_W-1:0] idft_tap_wr_addr;
  wire [CE_NLANE*CE_TAP_WORD_W-1:0] idft_tap_wr_data;
  wire idft_tok_valid;
  wire [CE_REC_W-1:0] idft_tok_rec;
  wire dft_tok_ready;
  wire dft_tap_release;

  // DFT to output
  wire dft_out_wr_en;
  wire [CE_OUT_ADDR_W-1:0] dft_out_wr_addr;
  wire [CE_NLANE*CE_EST_WORD_W-1:0] dft_out_wr_data;
  wire dft_tok_valid;
  wire [CE_REC_W-1:0] dft_tok_rec;
  wire out_tok_ready;
  wire out_ram_release;

  bz_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  bz_ce_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .ctrl_desc_valid(ctrl_desc_valid),
      .ctrl_desc_rec  (ctrl_desc_rec),
      .in_desc_pop    (in_desc_pop),
      .noise_stat_push(noise_stat_push),
      .noise_stat_data(noise_stat_data),
      .ctrl_stat_room (ctrl_stat_room),
      .in_err_inc     (in_err_inc),
      .dft_sat_inc    (dft_sat_inc),
      .out_slot_done  (out_slot_done)
  );

  bz_ce_in u_in (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .s_pil_tvalid    (s_pil_tvalid),
      .s_pil_tready    (s_pil_tready),
      .s_pil_tdata     (s_pil_tdata),
      .s_pil_tuser     (s_pil_tuser),
      .s_pil_tlast     (s_pil_tlast),
      .ctrl_desc_valid (ctrl_desc_valid),
      .ctrl_desc_rec   (ctrl_desc_rec),
      .in_desc_pop     (in_desc_pop),
      .in_tok_valid    (in_tok_valid),
      .in_tok_rec      (in_tok_rec),
      .idft_tok_ready  (idft_tok_ready),
      .idft_pil_rd_en  (idft_pil_rd_en),
      .idft_pil_rd_addr(idft_pil_rd_addr),
      .in_pil_rd_a     (in_pil_rd_a),
      .in_pil_rd_b     (in_pil_rd_b),
      .idft_pil_release(idft_pil_release),
      .in_err_inc      (in_err_inc)
  );

  bz_ce_idft u_idft (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .in_tok_valid    (in_tok_valid),
      .in_tok_rec      (in_tok_rec),
      .idft_tok_ready  (idft_tok_ready),
      .ctrl_stat_room  (ctrl_stat_room),
      .idft_pil_rd_en  (idft_pil_rd_en),
      .idft_pil_rd_addr(idft_pil_rd_addr),
      .in_pil_rd_a     (in_pil_rd_a),
      .in_pil_rd_b     (in_pil_rd_b),
      .idft_pil_release(idft_pil_release),
      .idft_tap_wr_en  (idft_tap_wr_en),
      .idft_tap_wr_addr(idft_tap_wr_addr),
      .idft_tap_wr_data(idft_tap_wr_data),
      .dft_tap_release (dft_tap_release),
      .idft_noise_start(idft_noise_start),
      .idft_noise_rec  (idft_noise_rec),
      .idft_noise_valid(idft_noise_valid),
      .idft_noise_power(idft_noise_power),
      .idft_noise_last (idft_noise_last),
      .noise_level_valid(noise_level_valid),
      .idft_tok_valid  (idft_tok_valid),
      .idft_tok_rec    (idft_tok_rec),
      .dft_tok_ready   (dft_tok_ready)
  );

  bz_ce_noise u_noise (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .idft_noise_start (idft_noise_start),
      .idft_noise_rec   (idft_noise_rec),
      .idft_noise_valid (idft_noise_valid),
      .idft_noise_power (idft_noise_power),
      .idft_noise_last  (idft_noise_last),
      .idft_tok_valid   (idft_tok_valid),
      .dft_tok_ready    (dft_tok_ready),
      .noise_stat_push  (noise_stat_push),
      .noise_stat_data  (noise_stat_data),
      .noise_level      (noise_level),
      .noise_level_valid(noise_level_valid)
  );

  bz_ce_dft u_dft (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .idft_tok_valid  (idft_tok_valid),
      .idft_tok_rec    (idft_tok_rec),
      .dft_tok_ready   (dft_tok_ready),
      .noise_level     (noise_level),
      .idft_tap_wr_en  (idft_tap_wr_en),
      .idft_tap_wr_addr(idft_tap_wr_addr),
      .idft_tap_wr_data(idft_tap_wr_data),
      .dft_tap_release (dft_tap_release),
      .dft_out_wr_en   (dft_out_wr_en),
      .dft_out_wr_addr (dft_out_wr_addr),
      .dft_out_wr_data (dft_out_wr_data),
      .out_ram_release (out_ram_release),
      .dft_sat_inc     (dft_sat_inc),
      .dft_tok_valid   (dft_tok_valid),
      .dft_tok_rec     (dft_tok_rec),
      .out_tok_ready   (out_tok_ready)
  );

  bz_ce_out u_out (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .dft_tok_valid  (dft_tok_valid),
      .dft_tok_rec    (dft_tok_rec),
      .out_tok_ready  (out_tok_ready),
      .dft_out_wr_en  (dft_out_wr_en),
      .dft_out_wr_addr(dft_out_wr_addr),
      .dft_out_wr_data(dft_out_wr_data),
      .out_ram_release(out_ram_release),
      .m_chn_tvalid   (m_chn_tvalid),
      .m_chn_tready   (m_chn_tready),
      .m_chn_tdata    (m_chn_tdata),
      .m_chn_tuser    (m_chn_tuser),
      .m_chn_tlast    (m_chn_tlast),
      .out_slot_done  (out_slot_done)
  );

endmodule
