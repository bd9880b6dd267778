// One transform lane with its frame driver and result monitor
module bz_ce_fft_tb_lane #(
    parameter integer INVERSE = 0,
    parameter string  NAME    = "fwd"
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output int   errors,
    output int   frames_out
);
  `include "bz_ce_defs.vh"

  localparam integer MAX_FRAMES = 256;
  localparam integer MAX_WORDS = MAX_FRAMES * CE_NMAX;

  logic [1:0] fft_ncode = CE_N64;
  logic fft_in_valid = 1'b0;
  logic fft_in_first = 1'b0;
  logic [CE_XF_CPLX_W-1:0] fft_in_data = '0;
  logic fft_out_valid;
  logic fft_out_first;
  logic [CE_XF_CPLX_W-1:0] fft_out_data;
  logic [CE_IDX_W-1:0] fft_out_index;

  bz_ce_fft #(
      .INVERSE(INVERSE)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_ncode    (fft_ncode),
      .fft_in_valid (fft_in_valid),
      .fft_in_first (fft_in_first),
      .fft_in_data  (fft_in_data),
      .fft_out_valid(fft_out_valid),
      .fft_out_first(fft_out_first),
      .fft_out_data (fft_out_data),
      .fft_out_index(fft_out_index)
  );

  // Vectors
  string vecdir;
  int frame_count;
  int frame_ncode[MAX_FRAMES];
  int frame_gap[MAX_FRAMES];
  logic [CE_XF_CPLX_W-1:0] in_words[MAX_WORDS];
  logic [CE_XF_CPLX_W-1:0] exp_words[MAX_WORDS];

  function automatic int size_of(int ncode);
    return 64 << ncode;
  endfunction

  function automatic int lat_of(int ncode);
    return (ncode == 2) ? CE_FFT_LAT_256 : (ncode == 1) ? CE_FFT_LAT_128 : CE_FFT_LAT_64;
  endfunction

  task automatic load();
    int fd;
    int code;
    int nwords;
    int nexp;
    string tag;
    logic [CE_XF_CPLX_W-1:0] value;
    if (!$value$plusargs("vecdir=%s", vecdir)) $fatal(1, "no +vecdir");
    fd = $fopen({vecdir, "/", NAME, "_in.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_in.txt", NAME);
    frame_count = 0;
    nwords = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s %d %d\n", tag, frame_ncode[frame_count], frame_gap[frame_count]);
      if (code != 3) break;
      if (tag != "frame") $fatal(1, "bad frame line in %s_in.txt", NAME);
      for (int i = 0; i < size_of(frame_ncode[frame_count]); i++) begin
        code = $fscanf(fd, "%h\n", value);
        if (code != 1) $fatal(1, "short frame in %s_in.txt", NAME);
        in_words[nwords++] = value;
      end
      frame_count++;
    end
    $fclose(fd);
    fd = $fopen({vecdir, "/", NAME, "_exp.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_exp.txt", NAME);
    nexp = 0;
    while ($fscanf(fd, "%h\n", value) == 1) exp_words[nexp++] = value;
    $fclose(fd);
    if (nexp != nwords || frame_count == 0) $fatal(1, "%s: %0d inputs, %0d expected", NAME, nwords, nexp);
  endtask

  // Frame start times, for the latency check
  int in_starts [$];
  int in_ncodes [$];
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Driver: idle data is random, and N changes only at a frame's first sample
  logic sent_all = 1'b0;

  initial begin
    int word_idx;
    load();
    wait (start);
    word_idx = 0;
    for (int f = 0; f < frame_count; f++) begin
      for (int g = 0; g < frame_gap[f]; g++) begin
        @(posedge clk);
        fft_in_valid <= 1'b0;
        fft_in_first <= 1'b0;
        fft_in_data  <= CE_XF_CPLX_W'({$urandom, $urandom});
      end
      for (int i = 0; i < size_of(frame_ncode[f]); i++) begin
        @(posedge clk);
        fft_ncode    <= frame_ncode[f][1:0];
        fft_in_valid <= 1'b1;
        fft_in_first <= (i == 0);
        fft_in_data  <= in_words[word_idx++];
        if (i == 0) begin
          in_starts.push_back(cycle + 1);
          in_ncodes.push_back(frame_ncode[f]);
        end
      end
    end
    @(posedge clk);
    fft_in_valid <= 1'b0;
    fft_in_first <= 1'b0;
    sent_all <= 1'b1;
  end

  // Monitor
  int out_idx = 0;
  int pos = 0;
  int cur_size = 0;
  int cur_frame = 0;
  int idle_after = 0;

  initial begin
    errors = 0;
    frames_out = 0;
  end

  always @(posedge clk) begin
    if (rst_n && fft_out_valid) begin
      if (out_idx >= MAX_WORDS || cur_frame >= frame_count && pos == 0) begin
        errors++;
        $error("%s: output beyond the expected frames", NAME);
      end else begin
        if (pos == 0) begin
          int start_cycle;
          int ncode;
          cur_size = size_of(frame_ncode[cur_frame]);
          if (!fft_out_first) begin
            errors++;
            $error("%s frame %0d: first output without out_first", NAME, cur_frame);
          end
          if (in_starts.size() == 0) begin
            errors++;
            $error("%s frame %0d: output before its input", NAME, cur_frame);
          end else begin
            start_cycle = in_starts.pop_front();
            ncode = in_ncodes.pop_front();
            if (cycle - start_cycle != lat_of(ncode)) begin
              errors++;
              $error("%s frame %0d: latency %0d, expected %0d", NAME, cur_frame, cycle - start_cycle, lat_of(ncode));
            end
          end
        end else if (fft_out_first) begin
          errors++;
          $error("%s frame %0d: out_first at position %0d", NAME, cur_frame, pos);
        end
        if (fft_out_index !== pos[CE_IDX_W-1:0]) begin
          errors++;
          $error("%s frame %0d: index %0d, expected %0d", NAME, cur_frame, fft_out_index, pos);
        end
        if (fft_out_data !== exp_words[out_idx]) begin
          errors++;
          if (errors < 20) begin
            $error("%s frame %0d position %0d: got re %0d im %0d, expected re %0d im %0d", NAME, cur_frame, pos,
                   $signed(fft_out_data[CE_XF_W-1:0]), $signed(fft_out_data[CE_XF_CPLX_W-1:CE_XF_W]),
                   $signed(exp_words[out_idx][CE_XF_W-1:0]), $signed(exp_words[out_idx][CE_XF_CPLX_W-1:CE_XF_W]));
          end
        end
        out_idx++;
        pos++;
        if (pos == cur_size) begin
          pos = 0;
          cur_frame++;
          frames_out++;
        end
      end
    end else if (rst_n && pos != 0) begin
      errors++;
      $error("%s frame %0d: out_valid dropped at position %0d", NAME, cur_frame, pos);
      pos = 0;
      cur_frame++;
    end
    if (sent_all) idle_after++;
  end

  // Done once every frame is out and the lane has stayed quiet for a while
  assign done = sent_all && (cur_frame >= frame_count) && (idle_after > CE_FFT_LAT_256 + CE_NMAX);

endmodule
