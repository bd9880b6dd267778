// Scoreboard of the antenna stream, the status entries and the beta bound
`timescale 1ns / 1ps

module bz_pc_tb_sb (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [255:0] tdata,
    input logic [  8:0] tuser,
    input logic         tlast
);

  localparam int NumAntennas = 64;
  localparam int BoundWidth = 192;

  string         case_name = "";
  int            max_reports = 10;
  int            errors = 0;

  // Expected antenna beats in file order. A reset marker ends a segment, and
  // ant_segment_end[s] is the index after the last beat of segment s.
  logic  [  8:0] ant_user           [$];
  logic          ant_last           [$];
  logic  [255:0] ant_data           [$];
  int            ant_segment_end    [$];

  // Expected status entries, the same way, as the STATUS word without its
  // level and the STATUS_BETA word
  logic  [ 31:0] stat_word          [$];
  logic  [ 31:0] stat_beta          [$];
  int            stat_segment_end   [$];

  // The model's power figures of every loaded slot, the same way
  int            power_tag          [$];
  int            power_log_n        [$];
  int            power_exp          [$];
  logic  [ 15:0] power_limit        [$][NumAntennas];
  logic  [ 55:0] power_acc          [$][NumAntennas];
  int            power_segment_end  [$];

  // progress
  int            segment = 0;
  int            ant_next = 0;
  int            stat_next = 0;
  int            power_next = 0;
  int            ant_seen = 0;
  int            ant_dropped = 0;
  int            stat_seen = 0;
  int            stat_dropped = 0;
  int            bound_checks = 0;
  int            beat_in_packet = 0;
  bit            power_known = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= max_reports) $error("[sb] case %s: %s", case_name, text);
    else if (errors == max_reports + 1)
      $display("[sb] case %s: further errors not shown", case_name);
  endfunction

  import bz_tb_text_pkg::split_line;

  // 64 hex digits, lane 7 first
  function automatic logic [255:0] parse_wide(input string text);
    logic [255:0] value;
    if ($sscanf(text, "%h", value) != 1) $fatal(1, "[sb] bad hex word %s", text);
    return value;
  endfunction

  task automatic load_antennas(input string path);
    int fd;
    string line;
    string words[$];
    int number;
    number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[sb] cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() == 1 && words[0] == "reset") begin
        ant_segment_end.push_back(ant_data.size());
        continue;
      end
      if (words.size() != 3 || words[2].len() != 64)
        $fatal(1, "[sb] malformed line %0d in %s", number, path);
      ant_user.push_back(9'(words[0].atohex()));
      ant_last.push_back(1'(words[1].atohex()));
      ant_data.push_back(parse_wide(words[2]));
    end
    ant_segment_end.push_back(ant_data.size());
    $fclose(fd);
  endtask

  task automatic load_status(input string path);
    int fd;
    string line;
    string words[$];
    int number;
    number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[sb] cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() == 1 && words[0] == "reset") begin
        stat_segment_end.push_back(stat_word.size());
        continue;
      end
      if (words.size() != 5) $fatal(1, "[sb] malformed line %0d in %s", number, path);
      stat_word.push_back({1'b1, 18'h0, 1'(words[2].atohex()), 4'(words[1].atohex()), 2'b00,
                           6'(words[0].atohex())});
      stat_beta.push_back({8'h00, 8'(words[4].atohex()), 16'(words[3].atohex())});
    end
    stat_segment_end.push_back(stat_word.size());
    $fclose(fd);
  endtask

  // One line a loaded slot: TAG LOG2N R P0..P63 ACC0..ACC63, R in decimal, the
  // rest in hex. Without the file the bound is not checked, and the run says so.
  task automatic load_power(input string path);
    int fd;
    string line;
    string words[$];
    int number;
    logic [15:0] limits[NumAntennas];
    logic [55:0] accs[NumAntennas];
    int exponent;
    number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("[sb] no %s", path);
      power_segment_end.push_back(0);
      return;
    end
    power_known = 1;
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      split_line(line, words);
      if (words.size() == 0) continue;
      if (words.size() == 1 && words[0] == "reset") begin
        power_segment_end.push_back(power_tag.size());
        continue;
      end
      if (words.size() != 3 + 2 * NumAntennas)
        $fatal(1, "[sb] malformed line %0d in %s", number, path);
      power_tag.push_back(words[0].atohex());
      power_log_n.push_back(words[1].atoi());
      if ($sscanf(words[2], "%d", exponent) != 1)
        $fatal(1, "[sb] bad exponent in line %0d of %s", number, path);
      power_exp.push_back(exponent);
      for (int a = 0; a < NumAntennas; a++) begin
        limits[a] = 16'(words[3+a].atohex());
        if ($sscanf(words[3+NumAntennas+a], "%h", accs[a]) != 1)
          $fatal(1, "[sb] bad accumulator in line %0d of %s", number, path);
      end
      power_limit.push_back(limits);
      power_acc.push_back(accs);
    end
    power_segment_end.push_back(power_tag.size());
    $fclose(fd);
  endtask

  function automatic int segments();
    return ant_segment_end.size();
  endfunction

  function automatic int ant_end();
    return ant_segment_end[segment];
  endfunction

  function automatic int stat_end();
    return stat_segment_end[segment];
  endfunction

  function automatic int power_end();
    return power_known ? power_segment_end[segment] : 0;
  endfunction

  // The expected lines of the current segment seen, all of them or the first
  // BEATS and ENTRIES
  function automatic bit complete(input int beats = -1, input int entries = -1);
    int ant_target;
    int stat_target;
    ant_target  = beats < 0 ? ant_end() : ant_segment_start() + beats;
    stat_target = entries < 0 ? stat_end() : stat_segment_start() + entries;
    return ant_next >= ant_target && stat_next >= stat_target;
  endfunction

  function automatic int ant_segment_start();
    return segment == 0 ? 0 : ant_segment_end[segment-1];
  endfunction

  function automatic int stat_segment_start();
    return segment == 0 ? 0 : stat_segment_end[segment-1];
  endfunction

  function automatic int ant_expected_total();
    return ant_data.size();
  endfunction

  // expected entries of loaded slots, which carry a beta
  function automatic int loaded_expected();
    int count;
    count = 0;
    foreach (stat_word[i]) if (!stat_word[i][12]) count++;
    return count;
  endfunction

  function automatic int stat_expected_total();
    return stat_word.size();
  endfunction

  // At a reset marker the unseen lines of the segment are dropped.
  task automatic reset_marker();
    if (segment + 1 >= segments() || segment + 1 >= stat_segment_end.size())
      $fatal(
          1,
          "[sb] case %s: reset in the script without a reset marker in ant.txt and status.txt",
          case_name
      );
    ant_dropped += ant_end() - ant_next;
    stat_dropped += stat_end() - stat_next;
    segment++;
    ant_next = ant_segment_end[segment-1];
    stat_next = stat_segment_end[segment-1];
    if (power_known) power_next = power_segment_end[segment-1];
    beat_in_packet = 0;
  endtask

  // bm^2 acc 2^z <= limit, exactly
  function automatic bit within_bound(input logic [15:0] bm, input int z, input logic [55:0] acc,
                                      input logic [15:0] limit);
    logic [BoundWidth-1:0] lhs;
    logic [BoundWidth-1:0] rhs;
    lhs = BoundWidth'(bm) * BoundWidth'(bm) * BoundWidth'(acc);
    rhs = BoundWidth'(limit);
    if (lhs == 0) return 1;
    if (z >= 0) begin
      if (z > 40) return 0;
      lhs = lhs << z;
    end else begin
      if (-z > 96) return 1;
      rhs = rhs << (-z);
    end
    return lhs <= rhs;
  endfunction

  // 100 bm^2 acc 2^z >= 98 limit, the limiting antenna near its limit
  function automatic bit near_limit(input logic [15:0] bm, input int z, input logic [55:0] acc,
                                    input logic [15:0] limit);
    logic [BoundWidth-1:0] lhs;
    logic [BoundWidth-1:0] rhs;
    lhs = BoundWidth'(bm) * BoundWidth'(bm) * BoundWidth'(acc) * 100;
    rhs = BoundWidth'(limit) * 98;
    if (z >= 0) begin
      if (z > 40) return 1;
      lhs = lhs << z;
    end else begin
      if (-z > 96) return 0;
      rhs = rhs << (-z);
    end
    return lhs >= rhs;
  endfunction

  // The RTL's own beta against the model's accumulators and table: every
  // antenna within its limit, the limiting antenna chosen by
  // cross-multiplication and loaded to 98 % of its limit.
  function automatic void check_bound(input logic [31:0] status, input logic [31:0] beta);
    int index;
    int limiting;
    int z;
    logic [15:0] bm;
    int be;
    logic [BoundWidth-1:0] left;
    logic [BoundWidth-1:0] right;
    index = -1;
    for (int i = power_next; i < power_end(); i++)
      if (power_tag[i] == int'(status[11:8])) begin
        index = i;
        break;
      end
    if (index < 0) begin
      fail($sformatf("status entry %08h %08h: no power line of tag %0d", status, beta, status[11:8]));
      return;
    end
    power_next = index + 1;
    bound_checks++;

    limiting = 0;
    for (int a = 1; a < NumAntennas; a++) begin
      left  = BoundWidth'(power_acc[index][a]) * BoundWidth'(power_limit[index][limiting]);
      right = BoundWidth'(power_acc[index][limiting]) * BoundWidth'(power_limit[index][a]);
      if (left > right) limiting = a;
    end
    if (power_acc[index][limiting] == 0) limiting = 0;
    if (int'(status[5:0]) != limiting)
      fail($sformatf(
           "tag %0d: limiting antenna %0d, cross-multiplication of the model's figures gives %0d",
           status[11:8],
           status[5:0],
           limiting
           ));

    bm = beta[15:0];
    be = int'($signed(beta[23:16]));
    if (power_acc[index][limiting] == 0) begin
      if (bm != 16'hffff || be != 127)
        fail($sformatf("tag %0d: no power, beta %04h %0d instead of the maximum code", status[11:8],
                       bm, be));
      return;
    end
    z = 2 * be + power_exp[index] + 2 - power_log_n[index];
    for (int a = 0; a < NumAntennas; a++)
      if (!within_bound(bm, z, power_acc[index][a], power_limit[index][a]))
        fail($sformatf(
             "tag %0d: beta %04h x 2^%0d puts antenna %0d above its limit %04h (acc %014h, R %0d)",
             status[11:8],
             bm,
             be,
             a,
             power_limit[index][a],
             power_acc[index][a],
             power_exp[index]
             ));
    if (be > -128 && !(bm == 16'hffff && be == 127) &&
        !near_limit(bm, z, power_acc[index][limiting], power_limit[index][limiting]))
      fail($sformatf(
           "tag %0d: beta %04h x 2^%0d loads antenna %0d below 98 %% of its limit %04h",
           status[11:8],
           bm,
           be,
           limiting,
           power_limit[index][limiting]
           ));
  endfunction

  // Status entry as read from STATUS and STATUS_BETA
  function automatic void status_entry(input logic [31:0] value, input logic [31:0] beta);
    logic [31:0] masked;
    logic [ 2:0] level;
    masked = value & ~32'h0007_0000;
    level  = value[18:16];
    stat_seen++;
    if (value[31] !== 1'b1 || value[7:6] !== 2'b0 || value[15:13] !== 3'b0 ||
        value[30:19] !== 12'b0 || level < 1 || level > 4)
      fail($sformatf(
           "status entry %0d reads %08h: valid, level 1 to 4 and zero spare bits expected",
           stat_seen,
           value
           ));
    if (beta[31:24] !== 8'b0)
      fail($sformatf("STATUS_BETA reads %08h with a spare bit set", beta));
    if (value[12] && (value[5:0] != 0 || beta != 0))
      fail($sformatf("erased entry %08h %08h with non-zero fields", value, beta));
    if (stat_next >= stat_end()) begin
      fail($sformatf("extra status entry %08h %08h (tag %0d)", value, beta, value[11:8]));
      return;
    end
    if (masked !== stat_word[stat_next] || beta !== stat_beta[stat_next])
      fail($sformatf(
           "status entry %0d: %08h %08h (antenna %0d tag %0d erased %0d), expected %08h %08h",
           stat_next,
           masked,
           beta,
           value[5:0],
           value[11:8],
           value[12],
           stat_word[stat_next],
           stat_beta[stat_next]
           ));
    stat_next++;
    if (power_known && !value[12]) check_bound(value, beta);
  endfunction

  // antenna beats
  always @(posedge clk) begin
    if (rst_n && tvalid === 1'b1 && tready === 1'b1) begin
      ant_seen++;
      if (ant_next >= ant_end()) begin
        fail($sformatf(
             "extra antenna beat, TUSER %03h TLAST %0d, after %0d expected beats",
             tuser,
             tlast,
             ant_next
             ));
      end else begin
        if (tuser !== ant_user[ant_next] || tlast !== ant_last[ant_next])
          fail($sformatf(
               "antenna beat %0d (packet beat %0d): TUSER %03h TLAST %0d, expected TUSER %03h TLAST %0d",
               ant_next,
               beat_in_packet,
               tuser,
               tlast,
               ant_user[ant_next],
               ant_last[ant_next]
               ));
        if (tdata !== ant_data[ant_next])
          fail($sformatf(
               "antenna beat %0d (TUSER %03h, packet beat %0d) data\n  seen     %064h\n  expected %064h",
               ant_next,
               ant_user[ant_next],
               beat_in_packet,
               tdata,
               ant_data[ant_next]
               ));
        ant_next++;
      end
      beat_in_packet = tlast === 1'b1 ? 0 : beat_in_packet + 1;
    end
  end

  // Lines left unseen at the end of the script
  function automatic void final_check();
    if (segment != segments() - 1)
      fail($sformatf("script ended in segment %0d of %0d", segment, segments()));
    if (ant_next < ant_end())
      fail($sformatf(
           "%0d antenna beats missing, first expected beat %0d (TUSER %03h)",
           ant_end() - ant_next,
           ant_next,
           ant_user[ant_next]
           ));
    if (stat_next < stat_end())
      fail($sformatf(
           "%0d status entries missing, first expected entry %0d (%08h)",
           stat_end() - stat_next,
           stat_next,
           stat_word[stat_next]
           ));
  endfunction

endmodule
