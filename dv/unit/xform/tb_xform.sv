// Transform engine unit testbench
module tb_xform;
  `include "bz_defs.vh"

  localparam integer MAX_FRAMES = 64;
  localparam integer MAX_SUB = MAX_FRAMES * BZ_NMAX;
  localparam integer MAX_SAMPLES = 4 * MAX_SUB;
  localparam integer SAMPLE_W = 2 * BZ_CPLX_W;
  localparam integer LATENCY_BUDGET = 35;
  localparam integer TIMEOUT = 400000;
  localparam integer DEMAP_LAT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic sol_e_valid = 1'b0;
  logic [BZ_Z_W-1:0] sol_e_data = '0;
  logic [BZ_PT_W-1:0] sol_e_pt = '0;
  logic sol_e_first = 1'b0;
  logic sol_e_last = 1'b0;
  logic xf_idft_pop;
  logic xf_i_valid;
  logic dm_i_ready;
  logic [SAMPLE_W-1:0] xf_i_data;
  logic [BZ_LOG2NMAX-1:0] xf_i_n;
  logic [1:0] xf_i_c;
  logic [BZ_PT_W-1:0] xf_i_pt;
  logic xf_i_first;
  logic xf_i_last;
  logic dm_d_valid = 1'b0;
  logic [SAMPLE_W-1:0] dm_d_data = '0;
  logic [BZ_LOG2NMAX-1:0] dm_d_n = '0;
  logic [1:0] dm_d_c = '0;
  logic [BZ_PT_W-1:0] dm_d_pt = '0;
  logic dm_d_first = 1'b0;
  logic dm_d_last = 1'b0;
  logic xf_xb_wr_en;
  logic [BZ_HDL_W-1:0] xf_xb_hdl;
  logic [BZ_LOG2NMAX-1:0] xf_xb_addr;
  logic [BZ_Z_W-1:0] xf_xb_wr_data;
  logic xf_xb_last;

  bz_xform dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sol_e_valid  (sol_e_valid),
      .sol_e_data   (sol_e_data),
      .sol_e_pt     (sol_e_pt),
      .sol_e_first  (sol_e_first),
      .sol_e_last   (sol_e_last),
      .xf_idft_pop  (xf_idft_pop),
      .xf_i_valid   (xf_i_valid),
      .dm_i_ready   (dm_i_ready),
      .xf_i_data    (xf_i_data),
      .xf_i_n       (xf_i_n),
      .xf_i_c       (xf_i_c),
      .xf_i_pt      (xf_i_pt),
      .xf_i_first   (xf_i_first),
      .xf_i_last    (xf_i_last),
      .dm_d_valid   (dm_d_valid),
      .dm_d_data    (dm_d_data),
      .dm_d_n       (dm_d_n),
      .dm_d_c       (dm_d_c),
      .dm_d_pt      (dm_d_pt),
      .dm_d_first   (dm_d_first),
      .dm_d_last    (dm_d_last),
      .xf_xb_wr_en  (xf_xb_wr_en),
      .xf_xb_hdl    (xf_xb_hdl),
      .xf_xb_addr   (xf_xb_addr),
      .xf_xb_wr_data(xf_xb_wr_data),
      .xf_xb_last   (xf_xb_last)
  );

  // Vectors
  logic [31:0] meta[0:MAX_FRAMES-1];
  logic [BZ_Z_W-1:0] idft_in[0:MAX_SUB-1];
  logic [SAMPLE_W-1:0] idft_out[0:MAX_SAMPLES-1];
  logic [SAMPLE_W-1:0] dft_in[0:MAX_SAMPLES-1];
  logic [BZ_Z_W-1:0] dft_out[0:MAX_SUB-1];
  int num_frames;
  int num_idft_out;
  int num_dft_out;

  // Knobs
  string vec_dir;
  int stall_pct = 0;
  int sol_gap_pct = 0;
  int dm_gap_pct = 0;
  int check_latency = 0;
  int reset_cycle = 0;

  // Bookkeeping
  longint cycle = 0;
  longint enabled_cycle = 0;
  int inflight = 0;
  int errors = 0;
  longint idft_last_in[MAX_FRAMES];
  longint dft_last_in[MAX_FRAMES];
  longint idft_last_pop[MAX_FRAMES];
  int pops = 0;
  int pop_frame = 0;
  int pop_frame_end = -1;
  int dframes[$];
  int idft_frames_out = 0;
  int dft_frames_out = 0;
  int idft_checked = 0;
  int dft_checked = 0;
  int max_idft_latency = 0;
  int max_dft_latency = 0;
  int expected_dft_frames = 0;

  function automatic int frame_n(int frame);
    return 64 << meta[frame][BZ_PT_NCODE_LSB+:2];
  endfunction

  function automatic int frame_log2(int frame);
    return 6 + meta[frame][BZ_PT_NCODE_LSB+:2];
  endfunction

  function automatic bit frame_final(int frame);
    return meta[frame][8];
  endfunction

  function automatic int bitrev(int value, int bits);
    int result = 0;
    for (int i = 0; i < bits; i++) result |= ((value >> i) & 1) << (bits - 1 - i);
    return result;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("%s", what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (dm_i_ready) enabled_cycle <= enabled_cycle + 1;
    if (rst_n) inflight <= inflight + (sol_e_valid ? 1 : 0) - (xf_idft_pop ? 1 : 0);
  end

  // A frame held in the input buffer (behind a backlog or an N change) is
  // timed from the pop of its last subcarrier, as if it had just arrived. The
  // pop pulse comes a cycle after the read, two after an unqueued write.
  always @(posedge clk) begin
    if (rst_n && xf_idft_pop) begin
      if (pop_frame_end < 0) pop_frame_end = frame_n(0);
      pops++;
      if (pops == pop_frame_end) begin
        idft_last_pop[pop_frame] = cycle;
        pop_frame++;
        if (pop_frame < num_frames) pop_frame_end += frame_n(pop_frame);
      end
    end
  end

  // Solver side: one subcarrier at most every 4 cycles, never more than
  // BZ_IDFT_FIFO_DEPTH issued and not popped
  task automatic solver_source();
    automatic int sub = 0;
    for (int frame = 0; frame < num_frames; frame++) begin
      automatic int n = frame_n(frame);
      repeat (meta[frame][31:16]) @(posedge clk);
      for (int j = 0; j < n; j++) begin
        while (inflight + (sol_e_valid ? 1 : 0) >= BZ_IDFT_FIFO_DEPTH || ($urandom_range(99) < sol_gap_pct))
          @(posedge clk);
        sol_e_valid <= 1'b1;
        sol_e_data <= idft_in[sub];
        sol_e_pt <= meta[frame][BZ_PT_W-1:0];
        sol_e_first <= (j == 0);
        sol_e_last <= (j == n - 1);
        sub++;
        @(posedge clk);
        if (j == n - 1) idft_last_in[frame] = cycle;
        sol_e_valid <= 1'b0;
        repeat (3) @(posedge clk);
      end
    end
  endtask

  // Demapper side of the IDFT. As in the demapper, a held first sample stops
  // only the IDFT, and a frozen pipeline stops both the IDFT and the samples
  // on their way to the DFT.
  logic dm_en = 1'b0;
  logic dm_hold = 1'b0;
  assign dm_i_ready = rst_n && dm_en && !dm_hold;

  always @(posedge clk) begin
    dm_en <= rst_n && ($urandom_range(99) >= dm_gap_pct);
    dm_hold <= ($urandom_range(99) < stall_pct);
  end

  // IDFT output check
  int ipos = 0;
  longint iprev = 0;
  always @(posedge clk) begin
    automatic bit to_dft = rst_n && xf_i_valid && dm_i_ready && (idft_checked < num_idft_out) &&
        !frame_final(idft_frames_out);
    automatic int dft_frame = idft_frames_out;
    automatic int dft_pos = ipos;
    if (rst_n && xf_i_valid && dm_i_ready) begin
      automatic int frame = idft_frames_out;
      automatic int n = frame_n(frame);
      if (idft_checked >= num_idft_out) begin
        fail("IDFT output beyond the expected samples");
      end else begin
        if (xf_i_data !== idft_out[idft_checked])
          fail($sformatf("IDFT frame %0d n %0d c %0d: got %h expected %h", frame, ipos / 4, ipos % 4,
                         xf_i_data, idft_out[idft_checked]));
        if (xf_i_n !== ipos / 4 || xf_i_c !== ipos % 4)
          fail($sformatf("IDFT frame %0d position %0d: index n %0d c %0d", frame, ipos, xf_i_n, xf_i_c));
        if (xf_i_pt !== meta[frame][BZ_PT_W-1:0])
          fail($sformatf("IDFT frame %0d pos %0d: pass tag %h expected %h", frame, ipos, xf_i_pt, meta[frame][BZ_PT_W-1:0]));
        if (xf_i_first !== (ipos == 0) || xf_i_last !== (ipos == 4 * n - 1))
          fail($sformatf("IDFT frame %0d position %0d: first %b last %b", frame, ipos, xf_i_first,
                         xf_i_last));
        if (ipos == 0) begin
          automatic longint start = (idft_last_pop[frame] - 2 > idft_last_in[frame]) ?
              idft_last_pop[frame] - 2 : idft_last_in[frame];
          automatic int latency = int'(cycle - start);
          if (latency > max_idft_latency) max_idft_latency = latency;
          if (check_latency && latency > LATENCY_BUDGET)
            fail($sformatf("IDFT frame %0d: first output %0d cycles after the last input", frame, latency));
        end else if (enabled_cycle != iprev + 1) begin
          fail($sformatf("IDFT frame %0d position %0d: output gap", frame, ipos));
        end
      end
      iprev = enabled_cycle;
      idft_checked++;
      ipos++;
      if (ipos == 4 * n) begin
        ipos = 0;
        idft_frames_out++;
      end
    end
    demap_step(to_dft, dft_frame, dft_pos);
  end

  // Demapper pipeline to the DFT: each accepted sample of a non-final frame
  // arrives DEMAP_LAT enabled cycles later
  logic line_valid[1:DEMAP_LAT];
  int line_frame[1:DEMAP_LAT];
  int line_pos[1:DEMAP_LAT];
  int dft_sample = 0;

  task automatic clear_line();
    for (int k = 1; k <= DEMAP_LAT; k++) line_valid[k] = 1'b0;
    dm_d_valid <= 1'b0;
    dft_sample = 0;
  endtask

  initial clear_line();

  task automatic demap_step(bit push, int push_frame, int push_pos);
    dm_d_valid <= 1'b0;
    if (rst_n) begin
      if (dm_en && line_valid[DEMAP_LAT]) begin
        automatic int frame = line_frame[DEMAP_LAT];
        automatic int pos = line_pos[DEMAP_LAT];
        automatic int n = frame_n(frame);
        dm_d_valid <= 1'b1;
        dm_d_data <= dft_in[dft_sample];
        dm_d_n <= pos / 4;
        dm_d_c <= pos % 4;
        dm_d_pt <= meta[frame][BZ_PT_W-1:0];
        dm_d_first <= (pos == 0);
        dm_d_last <= (pos == 4 * n - 1);
        if (pos == 0) dframes.push_back(frame);
        if (pos == 4 * n - 1) dft_last_in[frame] = cycle + 1;
        dft_sample++;
      end
      if (dm_en) begin
        for (int k = DEMAP_LAT; k > 1; k--) begin
          line_valid[k] = line_valid[k-1];
          line_frame[k] = line_frame[k-1];
          line_pos[k] = line_pos[k-1];
        end
        line_valid[1] = push;
        line_frame[1] = push_frame;
        line_pos[1] = push_pos;
      end
    end
  endtask

  // DFT output check, frames in the order they were sent
  int dpos = 0;
  longint dprev = 0;
  int dframe_index = 0;
  always @(posedge clk) begin
    if (rst_n && xf_xb_wr_en) begin
      automatic int frame = (dframe_index < dframes.size()) ? dframes[dframe_index] : -1;
      if (frame < 0) begin
        fail("DFT write with no frame sent");
      end else begin
        automatic int n = frame_n(frame);
        automatic int k = bitrev(dpos, frame_log2(frame));
        if (xf_xb_wr_data !== dft_out[dft_checked])
          fail($sformatf("DFT frame %0d p %0d: got %h expected %h", frame, dpos, xf_xb_wr_data,
                         dft_out[dft_checked]));
        if (xf_xb_addr !== k[BZ_LOG2NMAX-1:0])
          fail($sformatf("DFT frame %0d p %0d: address %0d expected %0d", frame, dpos, xf_xb_addr, k));
        if (xf_xb_hdl !== meta[frame][BZ_PT_HDL_LSB+:BZ_HDL_W])
          fail($sformatf("DFT frame %0d: handle %0d", frame, xf_xb_hdl));
        if (xf_xb_last !== (dpos == n - 1)) fail($sformatf("DFT frame %0d p %0d: last %b", frame, dpos, xf_xb_last));
        if (dpos == 0) begin
          automatic int latency = int'(cycle - dft_last_in[frame]);
          if (latency > max_dft_latency) max_dft_latency = latency;
          if (latency > LATENCY_BUDGET)
            fail($sformatf("DFT frame %0d: first write %0d cycles after the last input", frame, latency));
        end else if (cycle != dprev + 4) begin
          fail($sformatf("DFT frame %0d p %0d: write %0d cycles after the previous", frame, dpos,
                         cycle - dprev));
        end
        dprev = cycle;
        dft_checked++;
        dpos++;
        if (dpos == n) begin
          dpos = 0;
          dframe_index++;
          dft_frames_out++;
        end
      end
    end
  end

  initial begin
    int fd;
    if (!$value$plusargs("vecdir=%s", vec_dir)) $fatal(1, "no +vecdir");
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("sol_gap_pct=%d", sol_gap_pct));
    void'($value$plusargs("dm_gap_pct=%d", dm_gap_pct));
    void'($value$plusargs("check_latency=%d", check_latency));
    void'($value$plusargs("reset_cycle=%d", reset_cycle));
    fd = $fopen({vec_dir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/counts.txt", vec_dir);
    if ($fscanf(fd, "%d %d %d", num_frames, num_idft_out, num_dft_out) != 3) $fatal(1, "bad counts.txt");
    $fclose(fd);
    $readmemh({vec_dir, "/meta.hex"}, meta);
    $readmemh({vec_dir, "/idft_in.hex"}, idft_in);
    $readmemh({vec_dir, "/idft_out.hex"}, idft_out);
    if (num_dft_out > 0) begin
      $readmemh({vec_dir, "/dft_in.hex"}, dft_in);
      $readmemh({vec_dir, "/dft_out.hex"}, dft_out);
    end
    for (int frame = 0; frame < num_frames; frame++) if (!frame_final(frame)) expected_dft_frames++;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Reset under traffic, then the whole run again from the start
    if (reset_cycle > 0) begin
      fork
        solver_source();
      join_none
      repeat (reset_cycle) @(posedge clk);
      $display("xform %s: reset at cycle %0d with %0d IDFT samples and %0d DFT subcarriers out", vec_dir,
               reset_cycle, idft_checked, dft_checked);
      rst_n <= 1'b0;
      disable fork;
      sol_e_valid <= 1'b0;
      dm_d_valid <= 1'b0;
      @(posedge clk);
      inflight = 0;
      idft_checked = 0;
      dft_checked = 0;
      idft_frames_out = 0;
      dft_frames_out = 0;
      ipos = 0;
      dpos = 0;
      dframe_index = 0;
      dframes.delete();
      clear_line();
      pops = 0;
      pop_frame = 0;
      pop_frame_end = -1;
      repeat (5) @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
    end

    fork
      solver_source();
    join_none

    fork
      wait (idft_checked == num_idft_out && dft_checked == num_dft_out);
      begin
        repeat (TIMEOUT) @(posedge clk);
        $fatal(1, "timeout: IDFT %0d of %0d samples, DFT %0d of %0d subcarriers", idft_checked, num_idft_out,
               dft_checked, num_dft_out);
      end
    join_any
    disable fork;

    // Nothing more may come out
    repeat (200) @(posedge clk);
    if (idft_checked != num_idft_out || dft_checked != num_dft_out) fail("extra output after the last frame");
    if (dft_frames_out != expected_dft_frames) fail("DFT frame count");
    $display("xform %s: %0d frames, %0d IDFT samples and %0d DFT subcarriers checked", vec_dir, num_frames,
             idft_checked, dft_checked);
    $display("xform %s: latency beyond the last input: IDFT %0d%s, DFT %0d cycles", vec_dir, max_idft_latency,
             (stall_pct > 0 || sol_gap_pct > 0) ? " with stalls and gaps" : "", max_dft_latency);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
