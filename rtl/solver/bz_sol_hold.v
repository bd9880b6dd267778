// Fixed delay for data that arrives at most once every four cycles. The
// word is parked in one of ceil(DEPTH / 4) slots instead of DEPTH stages and
// read in the cycle DEPTH after its valid. With OUT_REG the slot select is
// followed by a register, for outputs that feed a multiplier.
module bz_sol_hold #(
    parameter integer WIDTH   = 1,
    parameter integer DEPTH   = 4,
    parameter integer OUT_REG = 0
) (
    input  wire             clk,
    // verilator lint_off UNUSEDSIGNAL  // the one-slot form has no pointers
    input  wire             rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  wire             hold_in_valid,
    input  wire [WIDTH-1:0] hold_in,
    output wire [WIDTH-1:0] hold_out
);

  localparam integer RING = DEPTH - OUT_REG;
  localparam integer SLOTS = (RING + 3) / 4;

  wire [WIDTH-1:0] hold_ring;

  generate
    if (SLOTS == 1) begin : g_one
      reg [WIDTH-1:0] hold_q;

      always @(posedge clk) begin
        if (hold_in_valid) begin
          hold_q <= hold_in;
        end
      end

      assign hold_ring = hold_q;
    end else begin : g_ring
      // One-hot pointers, so that the read is a plain AND-OR of the slots
      reg [RING-1:0] hold_valid_q;
      reg [SLOTS-1:0] hold_wr_q;
      reg [SLOTS-1:0] hold_rd_q;
      wire hold_rd = hold_valid_q[RING-1];
      wire [SLOTS*WIDTH-1:0] hold_slots;
      reg [WIDTH-1:0] hold_sel;
      integer k;
      genvar s;

      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        reg [WIDTH-1:0] slot_q;

        always @(posedge clk) begin
          if (hold_in_valid && hold_wr_q[s]) begin
            slot_q <= hold_in;
          end
        end

        assign hold_slots[s*WIDTH+:WIDTH] = slot_q;
      end

      always @(*) begin
        hold_sel = {WIDTH{1'b0}};
        for (k = 0; k < SLOTS; k = k + 1) begin
          hold_sel = hold_sel | ({WIDTH{hold_rd_q[k]}} & hold_slots[k*WIDTH+:WIDTH]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_valid_q <= {RING{1'b0}};
          hold_wr_q <= {{(SLOTS - 1) {1'b0}}, 1'b1};
          hold_rd_q <= {{(SLOTS - 1) {1'b0}}, 1'b1};
        end else begin
          hold_valid_q <= {hold_valid_q[RING-2:0], hold_in_valid};
          if (hold_in_valid) begin
            hold_wr_q <= {hold_wr_q[SLOTS-2:0], hold_wr_q[SLOTS-1]};
          end
          if (hold_rd) begin
            hold_rd_q <= {hold_rd_q[SLOTS-2:0], hold_rd_q[SLOTS-1]};
          end
        end
      end

      assign hold_ring = hold_sel;
    end

    if (OUT_REG != 0) begin : g_out_reg
      reg [WIDTH-1:0] hold_out_q;

      always @(posedge clk) begin
        hold_out_q <= hold_ring;
      end

      assign hold_out = hold_out_q;
    end else begin : g_out_wire
      assign hold_out = hold_ring;
    end
  endgenerate

endmodule
