// Equilibration of a C word. The largest active diagonal sets q[u] for every
// user and the pivot floor, and the scaled matrix B leaves combinationally
// from the held word in the third cycle after the take, straight into an
// engine's register file. The word register is held for those cycles, so
// the caller takes at most one word in four cycles.
module bz_pc_inv_front (
    clk,
    rst_n,
    fe_take,
    fe_word,
    fe_mask,
    fe_busy,
    fe_load,
    fe_bd,
    fe_bo,
    fe_q,
    fe_mask_out,
    fe_floor,
    fe_s
);

  `include "bz_pc_defs.vh"

  localparam integer FE_Q_W = 3;
  localparam integer FE_LEN_W = 5;
  localparam integer FE_FLOOR_W = 7;
  localparam integer FE_SUM_W = 4;
  localparam integer FE_WIDE_W = PC_CO_W + 14;
  localparam [FE_Q_W-1:0] FE_Q_MAX = 3'd7;
  localparam signed [PC_CO_W-1:0] FE_CO_MAX = 18'sh1FFFF;
  localparam signed [PC_CO_W-1:0] FE_CO_MIN = -18'sh20000;

  input wire clk;
  input wire rst_n;

  input wire fe_take;
  input wire [PC_CWORD_W-1:0] fe_word;
  input wire [PC_MASK_W-1:0] fe_mask;
  output wire fe_busy;

  output wire fe_load;
  output wire [PC_NUSR*PC_CD_W-1:0] fe_bd;
  output wire [PC_NOFF*2*PC_CO_W-1:0] fe_bo;
  output wire [PC_NUSR*FE_Q_W-1:0] fe_q;
  output wire [PC_MASK_W-1:0] fe_mask_out;
  output wire [FE_FLOOR_W-1:0] fe_floor;
  output wire [PC_C_EXP_W-1:0] fe_s;

  reg fe_valid_s1;
  reg fe_valid_s2;
  reg fe_valid_s3;
  reg [PC_CWORD_W-1:0] fe_word_q;
  reg [PC_MASK_W-1:0] fe_mask_q;

  reg [PC_CD_W-1:0] fe_amax;
  reg [PC_CD_W-1:0] fe_amax_s2;
  reg [PC_NUSR*FE_LEN_W-1:0] fe_len_s2;
  reg [PC_NUSR*FE_Q_W-1:0] fe_q_s3;
  reg [FE_FLOOR_W-1:0] fe_floor_s3;

  function automatic [FE_LEN_W-1:0] bitlen17;
    input [PC_CD_W-1:0] x;
    integer n;
    begin
      bitlen17 = {FE_LEN_W{1'b0}};
      for (n = 0; n < PC_CD_W; n = n + 1) begin
        if (x[n]) begin
          bitlen17 = n[FE_LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // sat(x * 2^n, 18)
  function automatic [PC_CO_W-1:0] shift_sat;
    input [PC_CO_W-1:0] x;
    input [FE_SUM_W-1:0] n;
    reg signed [FE_WIDE_W-1:0] wide;
    begin
      wide = $signed({{(FE_WIDE_W - PC_CO_W) {x[PC_CO_W-1]}}, x}) <<< n;
      if (wide > $signed({{(FE_WIDE_W - PC_CO_W) {1'b0}}, FE_CO_MAX})) begin
        shift_sat = FE_CO_MAX;
      end else if (wide < $signed({{(FE_WIDE_W - PC_CO_W) {1'b1}}, FE_CO_MIN})) begin
        shift_sat = FE_CO_MIN;
      end else begin
        shift_sat = wide[PC_CO_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s1 <= 1'b0;
      fe_valid_s2 <= 1'b0;
      fe_valid_s3 <= 1'b0;
    end else begin
      fe_valid_s1 <= fe_take;
      fe_valid_s2 <= fe_valid_s1;
      fe_valid_s3 <= fe_valid_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_mask_q <= {PC_MASK_W{1'b0}};
    end else if (fe_take) begin
      fe_mask_q <= fe_mask;
    end
  end

  always @(posedge clk) begin
    if (fe_take) begin
      fe_word_q <= fe_word;
    end
  end

  // Largest active diagonal and the length of every diagonal
  integer user;
  always @(*) begin
    fe_amax = {PC_CD_W{1'b0}};
    for (user = 0; user < PC_NUSR; user = user + 1) begin
      if (fe_mask_q[user] && (fe_word_q[PC_CD_W*user+:PC_CD_W] > fe_amax)) begin
        fe_amax = fe_word_q[PC_CD_W*user+:PC_CD_W];
      end
    end
  end

  always @(posedge clk) begin
    fe_amax_s2 <= fe_amax;
    for (user = 0; user < PC_NUSR; user = user + 1) begin
      fe_len_s2[FE_LEN_W*user+:FE_LEN_W] <= bitlen17(fe_word_q[PC_CD_W*user+:PC_CD_W]);
    end
  end

  // q[u] = min(7, fl(bitlen(Amax) - bitlen(cd[u]), 1)), floor = max(1, fl(Amax, 10))
  reg [PC_NUSR*FE_Q_W-1:0] fe_q_next;
  // verilator lint_off UNUSEDSIGNAL  // q takes the difference halved
  reg [FE_LEN_W-1:0] fe_len_diff;
  // verilator lint_on UNUSEDSIGNAL
  always @(*) begin
    fe_q_next = {(PC_NUSR * FE_Q_W) {1'b0}};
    for (user = 0; user < PC_NUSR; user = user + 1) begin
      fe_len_diff = bitlen17(fe_amax_s2) - fe_len_s2[FE_LEN_W*user+:FE_LEN_W];
      if (!fe_mask_q[user]) begin
        fe_q_next[FE_Q_W*user+:FE_Q_W] = {FE_Q_W{1'b0}};
      end else if (fe_len_diff[FE_LEN_W-1:1] > {1'b0, FE_Q_MAX}) begin
        fe_q_next[FE_Q_W*user+:FE_Q_W] = FE_Q_MAX;
      end else begin
        fe_q_next[FE_Q_W*user+:FE_Q_W] = fe_len_diff[FE_Q_W:1];
      end
    end
  end

  always @(posedge clk) begin
    fe_q_s3 <= fe_q_next;
    if (fe_amax_s2[PC_CD_W-1:10] == {FE_FLOOR_W{1'b0}}) begin
      fe_floor_s3 <= {{(FE_FLOOR_W - 1) {1'b0}}, 1'b1};
    end else begin
      fe_floor_s3 <= fe_amax_s2[PC_CD_W-1:10];
    end
  end

  // Scaled matrix B
  genvar u;
  genvar v;
  generate
    for (u = 0; u < PC_NUSR; u = u + 1) begin : g_diag
      wire [FE_Q_W-1:0] qu = fe_q_s3[FE_Q_W*u+:FE_Q_W];
      assign fe_bd[PC_CD_W*u+:PC_CD_W] = fe_word_q[PC_CD_W*u+:PC_CD_W] << {qu, 1'b0};
    end
    for (u = 0; u < PC_NUSR; u = u + 1) begin : g_row
      for (v = u + 1; v < PC_NUSR; v = v + 1) begin : g_col
        localparam integer O = 7 * u - u * (u - 1) / 2 + v - u - 1;
        localparam integer LSB = PC_C_CO_LSB + 2 * PC_CO_W * O;
        wire [FE_SUM_W-1:0] qsum = {1'b0, fe_q_s3[FE_Q_W*u+:FE_Q_W]} + {1'b0, fe_q_s3[FE_Q_W*v+:FE_Q_W]};
        assign fe_bo[2*PC_CO_W*O+:PC_CO_W] = shift_sat(fe_word_q[LSB+:PC_CO_W], qsum);
        assign fe_bo[2*PC_CO_W*O+PC_CO_W+:PC_CO_W] = shift_sat(fe_word_q[LSB+PC_CO_W+:PC_CO_W], qsum);
      end
    end
  endgenerate

  assign fe_busy = fe_valid_s1 || fe_valid_s2 || fe_valid_s3;
  assign fe_load = fe_valid_s3;
  assign fe_q = fe_q_s3;
  assign fe_mask_out = fe_mask_q;
  assign fe_floor = fe_floor_s3;
  assign fe_s = fe_word_q[PC_C_EXP_LSB+:PC_C_EXP_W];

endmodule
