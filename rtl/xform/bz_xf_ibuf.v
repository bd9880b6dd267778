// IDFT input buffer of 64 subcarriers and the serializer behind it.
// The RAM read register doubles as the serializer, which hands user pair c
// of the subcarrier to the IDFT in cycle c and reads the next subcarrier
// while it sends the last pair, so a full buffer streams without bubbles.
module bz_xf_ibuf (
    clk,
    rst_n,
    sol_e_valid,
    sol_e_data,
    sol_e_pt,
    sol_e_first,
    xf_idft_pop,
    xf_ib_out_valid,
    xf_ib_out_take,
    xf_ib_out_data,
    xf_ib_out_pt,
    xf_ib_out_first
);
  `include "bz_defs.vh"
  `include "bz_xf.vh"
  input wire clk;
  input wire rst_n;
  input wire sol_e_valid;
  input wire [BZ_Z_W-1:0] sol_e_data;
  input wire [BZ_PT_W-1:0] sol_e_pt;
  input wire sol_e_first;
  output reg xf_idft_pop;
  output wire xf_ib_out_valid;
  input wire xf_ib_out_take;
  output wire [XF_SAMPLE_W-1:0] xf_ib_out_data;
  output wire [BZ_PT_W-1:0] xf_ib_out_pt;
  output wire xf_ib_out_first;

  localparam integer ADDR_W = 6;
  localparam integer WORD_W = BZ_Z_W + BZ_PT_W + 1;

  reg [ADDR_W-1:0] xf_ib_wr_ptr_q;
  reg [ADDR_W-1:0] xf_ib_rd_ptr_q;
  reg [ADDR_W:0] xf_ib_count_q;
  reg xf_ib_word_valid_q;
  reg [1:0] xf_ib_pair_q;

  wire [WORD_W-1:0] xf_ib_word;
  wire xf_ib_pair_done = xf_ib_out_take && (xf_ib_pair_q == 2'd3);
  wire xf_ib_read = (xf_ib_count_q != {(ADDR_W + 1) {1'b0}}) && (!xf_ib_word_valid_q || xf_ib_pair_done);

  bz_ram_dp #(
      .WIDTH (WORD_W),
      .DEPTH (BZ_IDFT_FIFO_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_buf (
      .clk        (clk),
      .ram_wr_en  (sol_e_valid),
      .ram_wr_addr(xf_ib_wr_ptr_q),
      .ram_wr_data({sol_e_first, sol_e_pt, sol_e_data}),
      .ram_rd_en  (xf_ib_read),
      .ram_rd_addr(xf_ib_rd_ptr_q),
      .ram_rd_data(xf_ib_word)
  );

  // Both counts are formed ahead, so that the late read decision only selects
  wire [ADDR_W:0] xf_ib_count_more = xf_ib_count_q + {{ADDR_W{1'b0}}, sol_e_valid};
  wire [ADDR_W:0] xf_ib_count_less = xf_ib_count_more - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_ib_wr_ptr_q <= {ADDR_W{1'b0}};
      xf_ib_rd_ptr_q <= {ADDR_W{1'b0}};
      xf_ib_count_q <= {(ADDR_W + 1) {1'b0}};
      xf_ib_word_valid_q <= 1'b0;
      xf_ib_pair_q <= 2'd0;
      xf_idft_pop <= 1'b0;
    end else begin
      xf_idft_pop <= xf_ib_read;
      if (sol_e_valid) begin
        xf_ib_wr_ptr_q <= xf_ib_wr_ptr_q + 1'b1;
      end
      if (xf_ib_read) begin
        xf_ib_rd_ptr_q <= xf_ib_rd_ptr_q + 1'b1;
      end
      xf_ib_count_q <= xf_ib_read ? xf_ib_count_less : xf_ib_count_more;
      if (xf_ib_read) begin
        xf_ib_word_valid_q <= 1'b1;
      end else if (xf_ib_pair_done) begin
        xf_ib_word_valid_q <= 1'b0;
      end
      if (xf_ib_out_take) begin
        xf_ib_pair_q <= xf_ib_pair_q + 1'b1;
      end
    end
  end

  assign xf_ib_out_valid = xf_ib_word_valid_q;
  assign xf_ib_out_data = xf_ib_word[XF_SAMPLE_W*xf_ib_pair_q+:XF_SAMPLE_W];
  assign xf_ib_out_pt = xf_ib_word[BZ_Z_W+:BZ_PT_W];
  assign xf_ib_out_first = xf_ib_word[WORD_W-1] && (xf_ib_pair_q == 2'd0);

endmodule
