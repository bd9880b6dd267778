// LLR scoreboard against the model's llr.txt
`timescale 1ns / 1ps

module bz_tb_llr_sb (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [63:0] tdata,
    input logic [ 2:0] tid,
    input logic [ 8:0] tuser,
    input logic        tlast
);

  localparam int NumUsers = 8;

  string        case_name = "";
  int           max_errors = 10;

  // expected beats, file order
  logic  [63:0] exp_data          [       $];
  logic         exp_last          [       $];

  // blocks and their user streams
  logic  [ 8:0] block_tuser       [       $];
  int           block_beats       [       $];
  int           stream_start      [       $];  // index 8*block + user
  int           stream_length     [       $];

  // progress
  int           current = 0;
  int           left_in_block = 0;
  int           position          [NumUsers];
  int           received = 0;
  int           errors = 0;

  function automatic int expected_beats();
    return exp_data.size();
  endfunction

  function automatic int block_count();
    return block_tuser.size();
  endfunction

  function automatic bit complete();
    return current >= block_tuser.size();
  endfunction

  task automatic new_block(input logic [8:0] user_field);
    block_tuser.push_back(user_field);
    block_beats.push_back(0);
    for (int u = 0; u < NumUsers; u++) begin
      stream_start.push_back(0);
      stream_length.push_back(0);
    end
  endtask

  task automatic load(input string path, input string name);
    int fd;
    int count;
    int line;
    int block;
    int last_user;
    logic [3:0] user;
    logic [8:0] user_field;
    logic last;
    logic [63:0] data;

    case_name = name;
    exp_data.delete();
    exp_last.delete();
    block_tuser.delete();
    block_beats.delete();
    stream_start.delete();
    stream_length.delete();

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[sb] cannot open %s", path);
    line = 0;
    block = -1;
    last_user = -1;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h %h %h\n", user, user_field, last, data);
      if (count <= 0) break;
      if (count != 4 || user >= NumUsers)
        $fatal(1, "[sb] malformed line %0d in %s", line + 1, path);

      // A new block starts where TUSER changes or the user order restarts.
      if (block < 0 || user_field != block_tuser[block] || int'(user) < last_user) begin
        new_block(user_field);
        block++;
        last_user = -1;
      end
      if (int'(user) != last_user) begin
        if (stream_length[8*block+user] != 0)
          $fatal(1, "[sb] user %0d split inside block %0d of %s", user, block, path);
        stream_start[8*block+user] = line;
        last_user = user;
      end
      stream_length[8*block+user]++;
      block_beats[block]++;
      exp_data.push_back(data);
      exp_last.push_back(last);
      line++;
    end
    $fclose(fd);
    restart();
  endtask

  task automatic restart();
    current  = 0;
    received = 0;
    errors   = 0;
    for (int u = 0; u < NumUsers; u++) position[u] = 0;
    left_in_block = block_tuser.size() > 0 ? block_beats[0] : 0;
  endtask

  function automatic string block_name(input logic [8:0] user_field);
    return $sformatf("tag %0d blk %0d%s", user_field[7:4], user_field[3:0],
                     user_field[8] ? " erased" : "");
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("[sb] case %s: %s", case_name, text);
    if (errors >= max_errors) $fatal(1, "[sb] case %s: %0d errors, stopping", case_name, errors);
  endtask

  // Users of the current block may interleave. Every beat must belong to the
  // current block and match the next expected beat of its user.
  task automatic check_beat();
    int index;
    int stream;

    received++;
    if (complete()) begin
      fail($sformatf(
           "extra beat after the last expected block: user %0d %s data %016h last %0d",
           tid,
           block_name(
               tuser
           ),
           tdata,
           tlast
           ));
      return;
    end

    if (tuser != block_tuser[current]) begin
      fail($sformatf(
           "block %0d (%s) expects %0d more beats, seen user %0d beat of %s data %016h last %0d",
           current,
           block_name(
               block_tuser[current]
           ),
           left_in_block,
           tid,
           block_name(
               tuser
           ),
           tdata,
           tlast
           ));
      return;
    end

    stream = 8 * current + tid;
    if (position[tid] >= stream_length[stream]) begin
      fail($sformatf(
           "block %0d (%s) user %0d: extra beat %0d (expected %0d), data %016h last %0d",
           current,
           block_name(
               tuser
           ),
           tid,
           position[tid],
           stream_length[stream],
           tdata,
           tlast
           ));
      return;
    end

    index = stream_start[stream] + position[tid];
    if (tdata !== exp_data[index] || tlast !== exp_last[index])
      fail($sformatf(
           "block %0d (%s) user %0d beat %0d: expected data %016h last %0d, seen data %016h last %0d",
           current,
           block_name(
               tuser
           ),
           tid,
           position[tid],
           exp_data[index],
           exp_last[index],
           tdata,
           tlast
           ));

    position[tid]++;
    left_in_block--;
    if (left_in_block == 0) begin
      current++;
      for (int u = 0; u < NumUsers; u++) position[u] = 0;
      if (!complete()) left_in_block = block_beats[current];
    end
  endtask

  // Report the streams still open when the case ends.
  task automatic final_check();
    if (complete()) return;
    for (int u = 0; u < NumUsers; u++) begin
      if (position[u] < stream_length[8*current+u])
        fail($sformatf(
             "block %0d (%s) user %0d: %0d of %0d beats received",
             current,
             block_name(
                 block_tuser[current]
             ),
             u,
             position[u],
             stream_length[8*current+u]
             ));
    end
    fail($sformatf(
         "%0d of %0d blocks complete, %0d of %0d beats received",
         current,
         block_tuser.size(),
         received,
         exp_data.size()
         ));
  endtask

  // Beats in reset are the checker's business. From a random start the valid
  // flop can hold a stale 1 until the first edge.
  always @(posedge clk) begin
    if (rst_n && tvalid === 1'b1 && tready === 1'b1) check_beat();
  end

endmodule
