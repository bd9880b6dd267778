// Text helpers for the testbenches' case files
package bz_tb_text_pkg;

  // Words of a line, split on blanks, tabs and line ends
  function automatic void split_line(input string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'd13) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

endpackage
