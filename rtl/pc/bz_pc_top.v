// Downlink precoder top: the reset synchronizer and the six units. A slot is
// prepared in one plane pair (loader, inverse, power unit) while the blocks
// of the slot before are precoded from the other (symbols and antennas
// units).
module bz_pc_top (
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
    s_chn_tvalid,
    s_chn_tready,
    s_chn_tdata,
    s_chn_tuser,
    s_chn_tlast,
    s_sym_tvalid,
    s_sym_tready,
    s_sym_tdata,
    s_sym_tuser,
    s_sym_tlast,
    m_ant_tvalid,
    m_ant_tready,
    m_ant_tdata,
    m_ant_tuser,
    m_ant_tlast
);

  `include "bz_pc_defs.vh"
  `include "bz_pc_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PC_APB_ADDR_W-1:0] paddr;
  input wire [PC_APB_DATA_W-1:0] pwdata;
  input wire [PC_APB_STRB_W-1:0] pstrb;
  input wire [PC_APB_PROT_W-1:0] pprot;
  output wire [PC_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  input wire s_chn_tvalid;
  output wire s_chn_tready;
  input wire [PC_AXIS_W-1:0] s_chn_tdata;
  input wire [PC_CHN_TUSER_W-1:0] s_chn_tuser;
  input wire s_chn_tlast;
  input wire s_sym_tvalid;
  output wire s_sym_tready;
  input wire [PC_AXIS_W-1:0] s_sym_tdata;
  input wire [PC_SYM_TUSER_W-1:0] s_sym_tuser;
  input wire s_sym_tlast;
  output wire m_ant_tvalid;
  input wire m_ant_tready;
  output wire [PC_AXIS_W-1:0] m_ant_tdata;
  output wire [PC_ANT_TUSER_W-1:0] m_ant_tuser;
  output wire m_ant_tlast;

  wire rst_sync_n;

  // Control
  wire ctl_desc_valid;
  wire [PC_DESC_W-1:0] ctl_desc;
  // verilator lint_off UNUSEDSIGNAL
  // Control reads the queue level itself, for QUEUE and the push decision
  wire [PC_F_LEVEL_W-1:0] ctl_desc_level;
  // verilator lint_on UNUSEDSIGNAL
  wire ld_desc_take;
  wire pow_beta_busy;
  wire [PC_ANT_IDX_W-1:0] pow_limit_idx;
  wire [PC_LIMIT_W-1:0] ctl_limit;
  wire pow_stat_valid;
  wire [PC_ST_W-1:0] pow_stat;
  wire ld_chn_err;
  wire sym_err;
  wire sym_skip;
  wire [PC_BLK_W-1:0] sym_skip_count;
  wire [PC_BLK_W-1:0] inv_clamp_count;
  wire [PC_CNT_AMOUNT_W-1:0] ant_sat_count;
  wire ant_block_done;

  // Loader to inverse
  wire ld_c_valid;
  wire inv_c_ready;
  wire [PC_CWORD_W-1:0] ld_c_word;
  wire [PC_MASK_W-1:0] ld_c_mask;
  wire [PC_TOK_W-1:0] ld_c_tok;

  // Inverse to power
  wire inv_tok_valid;
  wire pow_tok_ready;
  wire [PC_TOK_W-1:0] inv_tok;

  // H plane ports
  wire pow_h_req;
  wire pow_h_pair;
  wire [PC_HADDR_W-1:0] pow_h_addr;
  wire ld_h_gnt;
  wire [PC_HROW_W-1:0] ld_h_pow_rdata;
  wire ant_h_req;
  wire ant_h_pair;
  wire [PC_HADDR_W-1:0] ant_h_addr;
  wire [PC_HROW_W-1:0] ld_h_ant_rdata;

  // A buffer ports
  wire pow_a_req;
  wire pow_a_pair;
  wire [PC_AADDR_W-1:0] pow_a_addr;
  wire inv_a_gnt;
  wire [PC_AWORD_W-1:0] inv_a_pow_rdata;
  wire sym_a_req;
  wire sym_a_pair;
  wire [PC_AADDR_W-1:0] sym_a_addr;
  wire [PC_AWORD_W-1:0] inv_a_sym_rdata;

  // Pairs and beta
  wire [PC_NPAIR-1:0] ld_alloc;
  wire [PC_NPAIR-1:0] pow_prep_done;
  wire [PC_NPAIR-1:0] ant_use_done;
  wire [PC_NPAIR-1:0] pow_beta_ready;
  wire [PC_BM_W-1:0] pow_bm0;
  wire [PC_BE_W-1:0] pow_be0;
  wire [PC_BM_W-1:0] pow_bm1;
  wire [PC_BE_W-1:0] pow_be1;

  // Slot records
  wire ld_slot_valid;
  wire sym_slot_ready;
  wire [PC_SLOT_W-1:0] ld_slot;

  // Symbols to antennas
  wire sym_u_valid;
  wire ant_u_ready;
  wire [PC_UVEC_W-1:0] sym_u;
  wire [PC_F_W-1:0] sym_u_f;
  wire [PC_LOG2NMAX-1:0] sym_u_k;
  wire [PC_NCODE_W-1:0] sym_u_ncode;
  wire sym_u_pair;
  wire [PC_TAG_W-1:0] sym_u_tag;
  wire [PC_BLK_W-1:0] sym_u_block;
  wire sym_u_zero;
  wire sym_u_erased_all;
  wire sym_u_erased_last;
  wire sym_u_release;

  bz_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  bz_pc_ctrl u_ctrl (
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
      .ctl_desc_valid (ctl_desc_valid),
      .ctl_desc       (ctl_desc),
      .ctl_desc_level (ctl_desc_level),
      .ld_desc_take   (ld_desc_take),
      .pow_beta_busy  (pow_beta_busy),
      .pow_limit_idx  (pow_limit_idx),
      .ctl_limit      (ctl_limit),
      .pow_stat_valid (pow_stat_valid),
      .pow_stat       (pow_stat),
      .ld_chn_err     (ld_chn_err),
      .sym_err        (sym_err),
      .sym_skip       (sym_skip),
      .sym_skip_count (sym_skip_count),
      .inv_clamp_count(inv_clamp_count),
      .ant_sat_count  (ant_sat_count),
      .ant_block_done (ant_block_done)
  );

  bz_pc_load u_load (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .s_chn_tvalid  (s_chn_tvalid),
      .s_chn_tready  (s_chn_tready),
      .s_chn_tdata   (s_chn_tdata),
      .s_chn_tuser   (s_chn_tuser),
      .s_chn_tlast   (s_chn_tlast),
      .ctl_desc_valid(ctl_desc_valid),
      .ctl_desc      (ctl_desc),
      .ld_desc_take  (ld_desc_take),
      .ld_chn_err    (ld_chn_err),
      .ld_c_valid    (ld_c_valid),
      .inv_c_ready   (inv_c_ready),
      .ld_c_word     (ld_c_word),
      .ld_c_mask     (ld_c_mask),
      .ld_c_tok      (ld_c_tok),
      .pow_h_req     (pow_h_req),
      .pow_h_pair    (pow_h_pair),
      .pow_h_addr    (pow_h_addr),
      .ld_h_gnt      (ld_h_gnt),
      .ld_h_pow_rdata(ld_h_pow_rdata),
      .ant_h_req     (ant_h_req),
      .ant_h_pair    (ant_h_pair),
      .ant_h_addr    (ant_h_addr),
      .ld_h_ant_rdata(ld_h_ant_rdata),
      .ld_alloc      (ld_alloc),
      .pow_prep_done (pow_prep_done),
      .ant_use_done  (ant_use_done),
      .ld_slot_valid (ld_slot_valid),
      .sym_slot_ready(sym_slot_ready),
      .ld_slot       (ld_slot)
  );

  bz_pc_inv u_inv (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ld_c_valid     (ld_c_valid),
      .inv_c_ready    (inv_c_ready),
      .ld_c_word      (ld_c_word),
      .ld_c_mask      (ld_c_mask),
      .ld_c_tok       (ld_c_tok),
      .inv_tok_valid  (inv_tok_valid),
      .pow_tok_ready  (pow_tok_ready),
      .inv_tok        (inv_tok),
      .inv_clamp_count(inv_clamp_count),
      .pow_a_req      (pow_a_req),
      .pow_a_pair     (pow_a_pair),
      .pow_a_addr     (pow_a_addr),
      .inv_a_gnt      (inv_a_gnt),
      .inv_a_pow_rdata(inv_a_pow_rdata),
      .sym_a_req      (sym_a_req),
      .sym_a_pair     (sym_a_pair),
      .sym_a_addr     (sym_a_addr),
      .inv_a_sym_rdata(inv_a_sym_rdata)
  );

  bz_pc_pow u_pow (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .inv_tok_valid  (inv_tok_valid),
      .pow_tok_ready  (pow_tok_ready),
      .inv_tok        (inv_tok),
      .pow_h_req      (pow_h_req),
      .pow_h_pair     (pow_h_pair),
      .pow_h_addr     (pow_h_addr),
      .ld_h_gnt       (ld_h_gnt),
      .ld_h_pow_rdata (ld_h_pow_rdata),
      .pow_a_req      (pow_a_req),
      .pow_a_pair     (pow_a_pair),
      .pow_a_addr     (pow_a_addr),
      .inv_a_gnt      (inv_a_gnt),
      .inv_a_pow_rdata(inv_a_pow_rdata),
      .pow_beta_busy  (pow_beta_busy),
      .pow_limit_idx  (pow_limit_idx),
      .ctl_limit      (ctl_limit),
      .pow_stat_valid (pow_stat_valid),
      .pow_stat       (pow_stat),
      .pow_beta_ready (pow_beta_ready),
      .pow_bm0        (pow_bm0),
      .pow_be0        (pow_be0),
      .pow_bm1        (pow_bm1),
      .pow_be1        (pow_be1),
      .pow_prep_done  (pow_prep_done),
      .ld_alloc       (ld_alloc)
  );

  bz_pc_sym u_sym (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .s_sym_tvalid     (s_sym_tvalid),
      .s_sym_tready     (s_sym_tready),
      .s_sym_tdata      (s_sym_tdata),
      .s_sym_tuser      (s_sym_tuser),
      .s_sym_tlast      (s_sym_tlast),
      .ld_slot_valid    (ld_slot_valid),
      .sym_slot_ready   (sym_slot_ready),
      .ld_slot          (ld_slot),
      .pow_beta_ready   (pow_beta_ready),
      .pow_bm0          (pow_bm0),
      .pow_be0          (pow_be0),
      .pow_bm1          (pow_bm1),
      .pow_be1          (pow_be1),
      .sym_a_req        (sym_a_req),
      .sym_a_pair       (sym_a_pair),
      .sym_a_addr       (sym_a_addr),
      .inv_a_sym_rdata  (inv_a_sym_rdata),
      .sym_u_valid      (sym_u_valid),
      .ant_u_ready      (ant_u_ready),
      .sym_u            (sym_u),
      .sym_u_f          (sym_u_f),
      .sym_u_k          (sym_u_k),
      .sym_u_ncode      (sym_u_ncode),
      .sym_u_pair       (sym_u_pair),
      .sym_u_tag        (sym_u_tag),
      .sym_u_block      (sym_u_block),
      .sym_u_zero       (sym_u_zero),
      .sym_u_erased_all (sym_u_erased_all),
      .sym_u_erased_last(sym_u_erased_last),
      .sym_u_release    (sym_u_release),
      .sym_err          (sym_err),
      .sym_skip         (sym_skip),
      .sym_skip_count   (sym_skip_count)
  );

  bz_pc_ant u_ant (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .sym_u_valid      (sym_u_valid),
      .ant_u_ready      (ant_u_ready),
      .sym_u            (sym_u),
      .sym_u_f          (sym_u_f),
      .sym_u_k          (sym_u_k),
      .sym_u_ncode      (sym_u_ncode),
      .sym_u_pair       (sym_u_pair),
      .sym_u_tag        (sym_u_tag),
      .sym_u_block      (sym_u_block),
      .sym_u_zero       (sym_u_zero),
      .sym_u_erased_all (sym_u_erased_all),
      .sym_u_erased_last(sym_u_erased_last),
      .sym_u_release    (sym_u_release),
      .ant_h_req        (ant_h_req),
      .ant_h_pair       (ant_h_pair),
      .ant_h_addr       (ant_h_addr),
      .ld_h_ant_rdata   (ld_h_ant_rdata),
      .m_ant_tvalid     (m_ant_tvalid),
      .m_ant_tready     (m_ant_tready),
      .m_ant_tdata      (m_ant_tdata),
      .m_ant_tuser      (m_ant_tuser),
      .m_ant_tlast      (m_ant_tlast),
      .ant_sat_count    (ant_sat_count),
      .ant_block_done   (ant_block_done),
      .ant_use_done     (ant_use_done)
  );

endmodule
