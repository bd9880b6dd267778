// Pilot stream rules of bz_ce_top: the input buffer and packets that wait for their descriptor

module bz_ce_stream_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic        pready,
    input logic        pslverr,
    input logic        s_pil_tvalid,
    input logic        s_pil_tready,
    input logic [ 7:0] s_pil_tuser,
    input logic        s_pil_tlast
);

  localparam logic [11:0] RegDescPush = 12'h020;
  localparam int BufferDepth = 4;

  // A tag this close ahead of the next push tag is at most 7 ahead of the
  // slot being framed, which has left the queue of four.
  localparam int UnpushedWindow = 3;

  string case_name = "";
  int    failures = 0;
  int    failed[string];

  function automatic void fail(input string check, input string text);
    failures++;
    failed[check]++;
    if (failures <= 20) $error("[tb] case %s: %s check: %s", case_name, check, text);
  endfunction

  // internal reset and edge R, rebuilt from rst_n as in bz_ce_top_chk
  logic rst_meta_q = 1'b0;
  logic rst_q = 1'b0;
  logic released;

  always_ff @(posedge clk) begin
    rst_meta_q <= rst_n;
    rst_q <= rst_meta_q;
  end

  always_ff @(posedge clk or negedge rst_q) begin
    if (!rst_q) released <= 1'b0;
    else released <= 1'b1;
  end

  // pilot beats since R, and those of the packet in flight taken unpushed
  int         cycle;
  bit         was_released;
  int         pushes;
  int         taken;
  bit         pil_open;
  logic [7:0] pil_user;
  int         waiting_beats;

  task automatic clear();
    cycle = 0;
    was_released = 0;
    pushes = 0;
    taken = 0;
    pil_open = 0;
    pil_user = '0;
    waiting_beats = 0;
  endtask

  initial clear();

  function automatic bit unpushed(input logic [7:0] user);
    return user[3:0] < 2 && int'(4'(user[7:4] - 4'(pushes))) < UnpushedWindow;
  endfunction

  always @(posedge clk or negedge rst_q) begin
    if (!rst_q) begin
      clear();
    end else begin
      cycle++;

      // The buffer is empty at R, and TREADY can only fall once it is full.
      if (released && !was_released && s_pil_tready !== 1'b1)
        fail("pil_buffer", $sformatf(
             "s_pil_tready %b at the edge after R, with the input buffer empty", s_pil_tready));
      if (released && s_pil_tready === 1'b0 && taken < BufferDepth)
        fail("pil_buffer", $sformatf(
             "cycle %0d: s_pil_tready low after only %0d pilot beats since R", cycle, taken));
      was_released = released;

      // Beats of a packet whose slot is not queued stay in the buffer.
      if (released && s_pil_tvalid && s_pil_tready) begin
        if (!pil_open) begin
          pil_user = s_pil_tuser;
          waiting_beats = 0;
        end
        if (unpushed(pil_user)) begin
          waiting_beats++;
          if (waiting_beats == BufferDepth + 1)
            fail("pil_descriptor", $sformatf(
                 "cycle %0d: %0d beats of pilot packet %02h taken before its descriptor was pushed (%0d pushed)",
                 cycle, waiting_beats, pil_user, pushes));
        end
        taken++;
        pil_open = !s_pil_tlast;
      end

      if (released && psel && penable && pready && pwrite && paddr == RegDescPush && !pslverr)
        pushes++;
    end
  end

endmodule

bind bz_ce_top bz_ce_stream_chk u_ce_stream_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pready      (pready),
    .pslverr     (pslverr),
    .s_pil_tvalid(s_pil_tvalid),
    .s_pil_tready(s_pil_tready),
    .s_pil_tuser (s_pil_tuser),
    .s_pil_tlast (s_pil_tlast)
);
