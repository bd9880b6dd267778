// LLR packer of one lane (users 2c + lane). Each user keeps a residue of up to
// six LLRs, so a sample of 2 mb LLRs gives at most one 64-bit beat. A beat
// leaves in the cycle after its sample fires and the user's last symbol always
// closes a beat, which carries TLAST.
module bz_demap_pack (
    clk,
    rst_n,
    pk_fire,
    pk_c,
    pk_mod,
    pk_first,
    pk_last,
    pk_llr_i,
    pk_llr_q,
    pk_tid,
    pk_tuser,
    pk_emit,
    pk_beat_valid,
    pk_beat
);
  `include "bz_defs.vh"
  `include "bz_demap.vh"

  localparam integer LLRS_W = DM_MB_MAX * BZ_LLR_W;
  localparam integer JOIN_W = DM_RES_W + BZ_LLR_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire pk_fire;
  input wire [1:0] pk_c;
  input wire [1:0] pk_mod;
  input wire pk_first;
  input wire pk_last;
  input wire [LLRS_W-1:0] pk_llr_i;
  input wire [LLRS_W-1:0] pk_llr_q;
  input wire [BZ_LLR_TID_W-1:0] pk_tid;
  input wire [BZ_LLR_TUSER_W-1:0] pk_tuser;
  output wire pk_emit;
  output reg pk_beat_valid;
  output reg [DM_BEAT_W-1:0] pk_beat;

  reg [DM_RES_W-1:0] pk_res_q[0:3];
  reg [DM_CNT_W-1:0] pk_cnt_q[0:3];

  reg [BZ_LLR_DATA_W-1:0] pk_sample;
  reg [DM_CNT_W:0] pk_nllr;
  wire [DM_RES_W-1:0] pk_res = pk_first ? {DM_RES_W{1'b0}} : pk_res_q[pk_c];
  wire [DM_CNT_W-1:0] pk_cnt = pk_first ? {DM_CNT_W{1'b0}} : pk_cnt_q[pk_c];
  wire [DM_CNT_W:0] pk_total = {1'b0, pk_cnt} + pk_nllr;
  wire [JOIN_W-1:0] pk_join = {{BZ_LLR_DATA_W{1'b0}}, pk_res} | ({{DM_RES_W{1'b0}}, pk_sample} << {pk_cnt, 3'b000});

  integer u;

  // I LLRs then Q LLRs of the symbol, first LLR in the low byte
  always @(*) begin
    case (pk_mod)
      BZ_MOD_QPSK: begin
        pk_sample = {48'd0, pk_llr_q[7:0], pk_llr_i[7:0]};
        pk_nllr   = 4'd2;
      end
      BZ_MOD_16Q: begin
        pk_sample = {32'd0, pk_llr_q[15:0], pk_llr_i[15:0]};
        pk_nllr   = 4'd4;
      end
      BZ_MOD_64Q: begin
        pk_sample = {16'd0, pk_llr_q[23:0], pk_llr_i[23:0]};
        pk_nllr   = 4'd6;
      end
      default: begin
        pk_sample = {pk_llr_q, pk_llr_i};
        pk_nllr   = 4'd8;
      end
    endcase
  end

  assign pk_emit = pk_total[DM_CNT_W];

  // Residues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (u = 0; u < 4; u = u + 1) begin
        pk_cnt_q[u] <= {DM_CNT_W{1'b0}};
      end
    end else if (pk_fire) begin
      pk_cnt_q[pk_c] <= pk_total[DM_CNT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (pk_fire) begin
      pk_res_q[pk_c] <= pk_emit ? pk_join[JOIN_W-1:BZ_LLR_DATA_W] : pk_join[DM_RES_W-1:0];
    end
  end

  // Beat register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_beat_valid <= 1'b0;
    end else begin
      pk_beat_valid <= pk_fire && pk_emit;
    end
  end

  always @(posedge clk) begin
    if (pk_fire && pk_emit) begin
      pk_beat <= {pk_last, pk_tuser, pk_tid, pk_join[BZ_LLR_DATA_W-1:0]};
    end
  end

endmodule
