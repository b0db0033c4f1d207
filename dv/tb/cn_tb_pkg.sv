// Shared counters, helpers and models of the instance testbench.
package cn_tb_pkg;

  // ==========================================================================
  // RESULT COUNTERS
  // ==========================================================================
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;  // rising edges since time zero
  longint unsigned last_progress;  // cycle of the last step of the script or on the links
  longint unsigned longest_stall;
  int unsigned fail_messages_left = 200;
  bit finished;  // the result has been printed

  // Functional cover points, created by tb_top before the models.
  typedef class cn_tb_cover;
  cn_tb_cover points;

  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;
  localparam bit [1:0] RESP_DECERR = 2'd3;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (fail_messages_left > 0) begin
        fail_messages_left--;
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic void fail(input string what);
    check(1'b0, what);
  endfunction

  function automatic void note_progress();
    if (cycle - last_progress > longest_stall) longest_stall = cycle - last_progress;
    last_progress = cycle;
  endfunction

  // $finish ends the run at the end of the time step, so the caller of an
  // abort goes on until then and can reach the end of the script as well.
  // The result is printed once, by the first of them.
  function automatic void finish_run();
    if (finished) return;
    finished = 1'b1;
    note_progress();
    if (points != null) points.report();
    $display("longest stall %0d cycles", longest_stall);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endfunction

  // A run that cannot continue counts one failure and ends at once.
  function automatic void abort_run(input string what);
    fail(what);
    finish_run();
  endfunction

  // ==========================================================================
  // TEXT HELPERS
  // ==========================================================================
  function automatic bit is_space(input byte c);
    return c == " " || c == "\t" || c == "\n" || c == 8'd13;
  endfunction

  // Splits a line into words, dropping everything from '#' onwards.
  function automatic void split_words(input string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte c;
      c = line[i];
      if (c == "#") break;
      if (is_space(c)) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit parse_hex(input string text, output bit [255:0] value);
    value = '0;
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte c;
      bit [3:0] digit;
      c = text[i];
      if (c >= "0" && c <= "9") digit = 4'(int'(c) - int'("0"));
      else if (c >= "a" && c <= "f") digit = 4'(int'(c) - int'("a") + 10);
      else if (c >= "A" && c <= "F") digit = 4'(int'(c) - int'("A") + 10);
      else if (c == "_") continue;
      else return 1'b0;
      value = {value[251:0], digit};
    end
    return 1'b1;
  endfunction

  function automatic bit parse_dec(input string text, output longint unsigned value);
    value = 0;
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte c;
      c = text[i];
      if (c < "0" || c > "9") return 1'b0;
      value = value * 10 + longint'(c) - longint'("0");
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // MODELS
  // ==========================================================================
  `include "cn_tb_cover.svh"
  `include "cn_tb_dram.svh"
  `include "cn_tb_host.svh"
  `include "cn_tb_peer.svh"
  `include "cn_tb_script.svh"

endpackage
