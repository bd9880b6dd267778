// Pool of split block buffers. Each physical buffer holds one block at N = 256
// and 256/N blocks at a smaller N, in parts selected by its upper address bits.
// A buffer keeps the N it was split at while any part is taken, and a block
// takes a part of a buffer already split at its N before it takes a whole one.
module bz_seq_pool (
    clk,
    rst_n,
    pool_take,
    pool_take_ncode,
    pool_free,
    pool_free_id,
    pool_avail,
    pool_pick,
    pool_busy,
    pool_ncode
);
  `include "bz_defs.vh"
  `include "bz_seq_defs.vh"

  parameter integer NBUF = 2;
  parameter integer BUF_W = 1;

  localparam integer ID_W = BUF_W + SEQ_PART_W;
  localparam integer NCODES = 4;

  input wire clk;
  input wire rst_n;
  input wire pool_take;
  input wire [1:0] pool_take_ncode;
  input wire pool_free;
  input wire [ID_W-1:0] pool_free_id;
  output reg [NCODES-1:0] pool_avail;
  output reg [NCODES*ID_W-1:0] pool_pick;
  output wire [NBUF*SEQ_NPART-1:0] pool_busy;
  output wire [NBUF*2-1:0] pool_ncode;

  reg [SEQ_NPART-1:0] pool_busy_q[0:NBUF-1];
  reg [1:0] pool_ncode_q[0:NBUF-1];
  wire [ID_W-1:0] pool_take_id;
  integer b;
  integer c;
  integer q;

  function integer nparts;
    input integer ncode;
    begin
      case (ncode)
        0: nparts = 4;
        1: nparts = 2;
        default: nparts = 1;
      endcase
    end
  endfunction

  // Free part per N: a part of a buffer split at that N, else a whole buffer.
  // The unused fourth N code never finds one.
  always @(*) begin
    pool_avail = {NCODES{1'b0}};
    pool_pick  = {(NCODES * ID_W) {1'b0}};
    for (c = 0; c <= BZ_N256; c = c + 1) begin
      for (b = NBUF - 1; b >= 0; b = b - 1) begin
        if (pool_busy_q[b] == {SEQ_NPART{1'b0}}) begin
          pool_avail[c] = 1'b1;
          pool_pick[c*ID_W+:ID_W] = {b[BUF_W-1:0], {SEQ_PART_W{1'b0}}};
        end
      end
      for (b = NBUF - 1; b >= 0; b = b - 1) begin
        for (q = SEQ_NPART - 1; q >= 0; q = q - 1) begin
          if (q < nparts(c) && pool_busy_q[b] != {SEQ_NPART{1'b0}} && pool_ncode_q[b] == c[1:0] &&
              !pool_busy_q[b][q]) begin
            pool_avail[c] = 1'b1;
            pool_pick[c*ID_W+:ID_W] = {b[BUF_W-1:0], q[SEQ_PART_W-1:0]};
          end
        end
      end
    end
  end

  assign pool_take_id = pool_pick[pool_take_ncode*ID_W+:ID_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NBUF; b = b + 1) begin
        pool_busy_q[b]  <= {SEQ_NPART{1'b0}};
        pool_ncode_q[b] <= BZ_N256;
      end
    end else begin
      for (b = 0; b < NBUF; b = b + 1) begin
        for (q = 0; q < SEQ_NPART; q = q + 1) begin
          if (pool_take && pool_take_id == {b[BUF_W-1:0], q[SEQ_PART_W-1:0]}) begin
            pool_busy_q[b][q] <= 1'b1;
          end else if (pool_free && pool_free_id == {b[BUF_W-1:0], q[SEQ_PART_W-1:0]}) begin
            pool_busy_q[b][q] <= 1'b0;
          end
        end
        if (pool_take && pool_take_id[ID_W-1:SEQ_PART_W] == b[BUF_W-1:0]) begin
          pool_ncode_q[b] <= pool_take_ncode;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NBUF; g = g + 1) begin : g_view
      assign pool_busy[g*SEQ_NPART+:SEQ_NPART] = pool_busy_q[g];
      assign pool_ncode[g*2+:2] = pool_ncode_q[g];
    end
  endgenerate

endmodule
