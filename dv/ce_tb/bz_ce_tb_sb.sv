// Scoreboard of the channel stream and the status entries
`timescale 1ns / 1ps

module bz_ce_tb_sb (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [255:0] tdata,
    input logic [  3:0] tuser,
    input logic         tlast
);

  string         case_name = "";
  int            max_reports = 10;
  int            errors = 0;

  // Expected channel beats in file order. A reset marker ends a segment, and
  // chn_segment_end[s] is the index after the last beat of segment s.
  logic  [  3:0] chn_user           [$];
  logic          chn_last           [$];
  logic  [255:0] chn_data           [$];
  int            chn_segment_end    [$];

  // Expected status entries, the same way
  logic  [ 15:0] stat_noise         [$];
  logic  [  3:0] stat_tag           [$];
  logic          stat_erased        [$];
  int            stat_segment_end   [$];

  // progress
  int            segment = 0;
  int            chn_next = 0;
  int            stat_next = 0;
  int            chn_seen = 0;
  int            chn_dropped = 0;
  int            stat_seen = 0;
  int            stat_dropped = 0;
  int            beat_in_packet = 0;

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

  task automatic load_channel(input string path);
    int fd;
    string line;
    string words[$];
    int number;
    chn_user.delete();
    chn_last.delete();
    chn_data.delete();
    chn_segment_end.delete();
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
        chn_segment_end.push_back(chn_data.size());
        continue;
      end
      if (words.size() != 3 || words[2].len() != 64)
        $fatal(1, "[sb] malformed line %0d in %s", number, path);
      chn_user.push_back(4'(words[0].atohex()));
      chn_last.push_back(1'(words[1].atohex()));
      chn_data.push_back(parse_wide(words[2]));
    end
    chn_segment_end.push_back(chn_data.size());
    $fclose(fd);
  endtask

  task automatic load_status(input string path);
    int fd;
    string line;
    string words[$];
    int number;
    stat_noise.delete();
    stat_tag.delete();
    stat_erased.delete();
    stat_segment_end.delete();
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
        stat_segment_end.push_back(stat_noise.size());
        continue;
      end
      if (words.size() != 3) $fatal(1, "[sb] malformed line %0d in %s", number, path);
      stat_noise.push_back(16'(words[0].atohex()));
      stat_tag.push_back(4'(words[1].atohex()));
      stat_erased.push_back(1'(words[2].atohex()));
    end
    stat_segment_end.push_back(stat_noise.size());
    $fclose(fd);
  endtask

  function automatic int segments();
    return chn_segment_end.size();
  endfunction

  function automatic int chn_end();
    return chn_segment_end[segment];
  endfunction

  function automatic int stat_end();
    return stat_segment_end[segment];
  endfunction

  // every expected line of the current segment seen
  function automatic bit complete();
    return chn_next >= chn_end() && stat_next >= stat_end();
  endfunction

  function automatic int chn_expected_total();
    return chn_data.size();
  endfunction

  function automatic int stat_expected_total();
    return stat_noise.size();
  endfunction

  // At a reset marker the unseen lines of the segment are dropped.
  task automatic reset_marker();
    if (segment + 1 >= segments() || segment + 1 >= stat_segment_end.size())
      $fatal(
          1,
          "[sb] case %s: reset in the script without a reset marker in chn.txt and status.txt",
          case_name
      );
    chn_dropped += chn_end() - chn_next;
    stat_dropped += stat_end() - stat_next;
    segment++;
    chn_next = chn_segment_end[segment-1];
    stat_next = stat_segment_end[segment-1];
    beat_in_packet = 0;
  endtask

  // Status entry as read from STATUS, checked against the next expected line
  function automatic void status_entry(input logic [31:0] value);
    logic [15:0] noise;
    logic [ 3:0] tag;
    logic        erased;
    logic [ 2:0] level;
    noise  = value[15:0];
    tag    = value[19:16];
    erased = value[20];
    level  = value[26:24];
    stat_seen++;
    if (value[31] !== 1'b1 || value[23:21] !== 3'b0 || value[30:27] !== 4'b0 ||
        level < 1 || level > 4)
      fail($sformatf(
           "status entry %0d reads %08h: valid, level 1 to 4 and zero spare bits expected",
           stat_seen,
           value
           ));
    if (stat_next >= stat_end()) begin
      fail($sformatf(
           "extra status entry %08h (noise_var %04h tag %0d erased %0d)", value, noise, tag, erased
           ));
      return;
    end
    if (noise !== stat_noise[stat_next] || tag !== stat_tag[stat_next] ||
        erased !== stat_erased[stat_next])
      fail($sformatf(
           "status entry %0d: noise_var %04h tag %0d erased %0d, expected %04h tag %0d erased %0d",
           stat_next,
           noise,
           tag,
           erased,
           stat_noise[stat_next],
           stat_tag[stat_next],
           stat_erased[stat_next]
           ));
    stat_next++;
  endfunction

  // channel beats
  always @(posedge clk) begin
    if (rst_n && tvalid === 1'b1 && tready === 1'b1) begin
      chn_seen++;
      if (chn_next >= chn_end()) begin
        fail($sformatf(
             "extra channel beat, TUSER %0d TLAST %0d, after %0d expected beats",
             tuser,
             tlast,
             chn_next
             ));
      end else begin
        if (tuser !== chn_user[chn_next] || tlast !== chn_last[chn_next])
          fail($sformatf(
               "channel beat %0d (packet beat %0d): TUSER %0d TLAST %0d, expected TUSER %0d TLAST %0d",
               chn_next,
               beat_in_packet,
               tuser,
               tlast,
               chn_user[chn_next],
               chn_last[chn_next]
               ));
        if (tdata !== chn_data[chn_next])
          fail($sformatf(
               "channel beat %0d (tag %0d, packet beat %0d) data\n  seen     %064h\n  expected %064h",
               chn_next,
               chn_user[chn_next],
               beat_in_packet,
               tdata,
               chn_data[chn_next]
               ));
        chn_next++;
      end
      beat_in_packet = tlast === 1'b1 ? 0 : beat_in_packet + 1;
    end
  end

  // Lines left unseen at the end of the script
  function automatic void final_check();
    if (segment != segments() - 1)
      fail($sformatf("script ended in segment %0d of %0d", segment, segments()));
    if (chn_next < chn_end())
      fail($sformatf(
           "%0d channel beats missing, first expected beat %0d (tag %0d)",
           chn_end() - chn_next,
           chn_next,
           chn_user[chn_next]
           ));
    if (stat_next < stat_end())
      fail($sformatf(
           "%0d status entries missing, first expected entry %0d (tag %0d)",
           stat_end() - stat_next,
           stat_next,
           stat_tag[stat_next]
           ));
  endfunction

endmodule
