// Carry-select adder of the butterfly width. The delay line's read
// multiplexer leaves too little of the cycle for a ripple adder over the whole
// width, and the keep stops synthesis from folding the halves back into one.
module bz_xf_csadd (
    xf_cs_a,
    xf_cs_b,
    xf_cs_carry,
    xf_cs_sum
);
  `include "bz_defs.vh"
  `include "bz_xf.vh"
  localparam integer HALF_W = XF_W / 2;

  input wire [XF_W-1:0] xf_cs_a;
  input wire [XF_W-1:0] xf_cs_b;
  input wire xf_cs_carry;
  output wire [XF_W-1:0] xf_cs_sum;

  (* keep *) wire [HALF_W:0] xf_cs_low;
  (* keep *) wire [XF_W-HALF_W-1:0] xf_cs_high0;
  (* keep *) wire [XF_W-HALF_W-1:0] xf_cs_high1;

  assign xf_cs_low = {1'b0, xf_cs_a[HALF_W-1:0]} + {1'b0, xf_cs_b[HALF_W-1:0]} + {{HALF_W{1'b0}}, xf_cs_carry};
  assign xf_cs_high0 = xf_cs_a[XF_W-1:HALF_W] + xf_cs_b[XF_W-1:HALF_W];
  assign xf_cs_high1 = xf_cs_a[XF_W-1:HALF_W] + xf_cs_b[XF_W-1:HALF_W] + 1'b1;
  assign xf_cs_sum = {xf_cs_low[HALF_W] ? xf_cs_high1 : xf_cs_high0, xf_cs_low[HALF_W-1:0]};

endmodule
