// Testbench shared definitions

package kur_tb_pkg;

  // Check tally and case name shared by every model
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  string case_name = "none";

  // Cycle count since time zero, kept by the testbench top
  longint unsigned cycle = 0;

  bit summary_printed = 0;

  // Ports are checked in reset from the second clock edge of the first
  // reset on. From a random initial state an asynchronous reset net inside
  // the block may already be low, so it sees no falling edge and its flops
  // take their reset values only at the first clock edge.
  bit reset_checks_armed = 0;

  function automatic void print_summary();
    summary_printed = 1;
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
  endfunction

  function automatic void check_passed();
    checks_passed++;
  endfunction

  // Choose whether $stop and $fatal exit the simulator at once. The run
  // clears it at the start, so that an assertion in the design ends the
  // simulation loop and the final block can still print the tally, and sets
  // it again before its own $fatal, which must give a non-zero exit code.
  function automatic void stop_is_fatal(bit fatal);
`ifdef VERILATOR
    $c("Verilated::threadContextp()->fatalOnError(", fatal, ");");
`endif
  endfunction

  // Report a failed check and end the run. The summary goes out before
  // $fatal so that the last line of a failing log still carries the tally.
  function automatic void check_failed(string source, string message);
    checks_failed++;
    $display("ERROR: [%s] case %s, cycle %0d: %s", source, case_name, cycle, message);
    print_summary();
    stop_is_fatal(1);
    $fatal(1, "%s: check failed", source);
  endfunction

  function automatic void note(string source, string message);
    $display("[%0d] %s: %s", cycle, source, message);
  endfunction

  // -------------------------------------------------------------------------
  // Random numbers
  // -------------------------------------------------------------------------

  // Use a private xorshift64* generator instead of $urandom so that a seed
  // gives the same latencies and stalls in both simulators.
  function automatic longint unsigned seed_state(longint unsigned seed, int unsigned stream);
    longint unsigned state;
    state = (seed + 64'h9E37_79B9_7F4A_7C15 * (64'(stream) + 1)) ^ 64'hD1B5_4A32_D192_ED03;
    if (state == 0) state = 64'h1;
    return state;
  endfunction

  function automatic int unsigned next_random(inout longint unsigned state);
    longint unsigned product;
    state   = state ^ (state >> 12);
    state   = state ^ (state << 25);
    state   = state ^ (state >> 27);
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  // True with the given percent chance
  function automatic bit chance(inout longint unsigned state, int unsigned percent);
    return (next_random(state) % 100) < percent;
  endfunction

  function automatic int unsigned random_range(inout longint unsigned state, int unsigned low,
                                               int unsigned high);
    if (high <= low) return low;
    return low + next_random(state) % (high - low + 1);
  endfunction

  // -------------------------------------------------------------------------
  // Case file reading
  // -------------------------------------------------------------------------

  // Strip the line end and surrounding blanks
  function automatic string trim(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
    while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                             text[last] == 8'd13))
    last--;
    if (last < first) return "";
    return text.substr(first, last);
  endfunction

  // Blank lines and '#' lines carry nothing
  function automatic bit is_content(string text);
    string body = trim(text);
    return body.len() != 0 && body[0] != "#";
  endfunction

  // First blank-separated word of a line
  function automatic string first_word(string text);
    string body = trim(text);
    int stop = 0;
    while (stop < body.len() && body[stop] != " " && body[stop] != "\t") stop++;
    if (stop == 0) return "";
    return body.substr(0, stop - 1);
  endfunction

  // Number of blank-separated words of a line
  function automatic int word_count(string text);
    string body = trim(text);
    int count = 0;
    bit in_word = 0;
    for (int i = 0; i < body.len(); i++) begin
      if (body[i] == " " || body[i] == "\t") begin
        in_word = 0;
      end else if (!in_word) begin
        in_word = 1;
        count++;
      end
    end
    return count;
  endfunction

  // Length of one word given by its index
  function automatic int word_length(string text, int index);
    string body = trim(text);
    int count = -1;
    int length = 0;
    bit in_word = 0;
    for (int i = 0; i < body.len(); i++) begin
      if (body[i] == " " || body[i] == "\t") begin
        in_word = 0;
      end else begin
        if (!in_word) begin
          in_word = 1;
          count++;
        end
        if (count == index) length++;
      end
    end
    return length;
  endfunction

  // True when every character of a word is a hexadecimal digit
  function automatic bit is_hex_word(string text, int index);
    string body = trim(text);
    int count = -1;
    bit in_word = 0;
    bit found = 0;
    for (int i = 0; i < body.len(); i++) begin
      if (body[i] == " " || body[i] == "\t") begin
        in_word = 0;
      end else begin
        if (!in_word) begin
          in_word = 1;
          count++;
        end
        if (count == index) begin
          found = 1;
          if (!((body[i] >= "0" && body[i] <= "9") || (body[i] >= "a" && body[i] <= "f") ||
                (body[i] >= "A" && body[i] <= "F")))
            return 0;
        end
      end
    end
    return found;
  endfunction

  // Read every content line of a file; a missing file leaves found low
  function automatic void read_lines(string path, output string lines[$], output bit found);
    int handle;
    string text;
    lines.delete();
    handle = $fopen(path, "r");
    found  = handle != 0;
    if (!found) return;
    while ($fgets(
        text, handle
    ) != 0) begin
      if (is_content(text)) lines.push_back(trim(text));
    end
    $fclose(handle);
  endfunction

  // Join a folder and a file name
  function automatic string case_path(string folder, string name);
    if (folder.len() == 0) return name;
    if (folder[folder.len()-1] == "/") return {folder, name};
    return {folder, "/", name};
  endfunction

endpackage
