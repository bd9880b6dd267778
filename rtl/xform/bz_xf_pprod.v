// One 18 x 18 twiddle product as four partial products of 9-bit halves, each
// from its own copy of the operand halves. The caller adds the halves in its
// next stages, because the adders that synthesis builds do not let the whole
// product fit one cycle.
module bz_xf_pprod (
    clk,
    xf_pp_load,
    xf_pp_mul,
    xf_pp_x,
    xf_pp_w,
    xf_pp_hh,
    xf_pp_hl,
    xf_pp_lh,
    xf_pp_ll
);
  `include "bz_defs.vh"
  localparam integer MW = BZ_MANT_W;
  localparam integer HW = MW / 2;

  input wire clk;
  input wire xf_pp_load;
  input wire xf_pp_mul;
  input wire [MW-1:0] xf_pp_x;
  input wire [MW-1:0] xf_pp_w;
  output reg signed [MW-1:0] xf_pp_hh;
  output reg signed [MW-1:0] xf_pp_hl;
  output reg signed [MW-1:0] xf_pp_lh;
  output reg [MW-1:0] xf_pp_ll;

  // High halves are signed, low halves unsigned. The keep stops synthesis
  // from merging the equal copies again.
  (* keep *) reg signed [HW-1:0] xf_pp_xh_hh_t2;
  (* keep *) reg signed [HW-1:0] xf_pp_wh_hh_t2;
  (* keep *) reg signed [HW-1:0] xf_pp_xh_hl_t2;
  (* keep *) reg signed [HW:0] xf_pp_wl_hl_t2;
  (* keep *) reg signed [HW:0] xf_pp_xl_lh_t2;
  (* keep *) reg signed [HW-1:0] xf_pp_wh_lh_t2;
  (* keep *) reg [HW-1:0] xf_pp_xl_ll_t2;
  (* keep *) reg [HW-1:0] xf_pp_wl_ll_t2;

  always @(posedge clk) begin
    if (xf_pp_load) begin
      xf_pp_xh_hh_t2 <= xf_pp_x[MW-1:HW];
      xf_pp_wh_hh_t2 <= xf_pp_w[MW-1:HW];
      xf_pp_xh_hl_t2 <= xf_pp_x[MW-1:HW];
      xf_pp_wl_hl_t2 <= {1'b0, xf_pp_w[HW-1:0]};
      xf_pp_xl_lh_t2 <= {1'b0, xf_pp_x[HW-1:0]};
      xf_pp_wh_lh_t2 <= xf_pp_w[MW-1:HW];
      xf_pp_xl_ll_t2 <= xf_pp_x[HW-1:0];
      xf_pp_wl_ll_t2 <= xf_pp_w[HW-1:0];
    end
  end

  always @(posedge clk) begin
    if (xf_pp_mul) begin
      xf_pp_hh <= xf_pp_xh_hh_t2 * xf_pp_wh_hh_t2;
      xf_pp_hl <= xf_pp_xh_hl_t2 * xf_pp_wl_hl_t2;
      xf_pp_lh <= xf_pp_xl_lh_t2 * xf_pp_wh_lh_t2;
      xf_pp_ll <= xf_pp_xl_ll_t2 * xf_pp_wl_ll_t2;
    end
  end

endmodule
