// Testbench text and random helpers
package tce_tb_pkg;

  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'd13;
  endfunction

  // Drops a '#' comment and the surrounding white space
  function automatic string strip(input string text);
    int first;
    int last;
    for (int k = 0; k < text.len(); k++) begin
      if (text.getc(k) == "#") begin
        text = k == 0 ? "" : text.substr(0, k - 1);
        break;
      end
    end
    first = 0;
    last  = text.len() - 1;
    while (first <= last && is_space(text.getc(first))) first++;
    while (last >= first && is_space(text.getc(last))) last--;
    return first > last ? "" : text.substr(first, last);
  endfunction

  function automatic int field_count(input string text);
    int count = 0;
    bit in_field = 1'b0;
    for (int k = 0; k < text.len(); k++) begin
      if (is_space(text.getc(k))) begin
        in_field = 1'b0;
      end else if (!in_field) begin
        in_field = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  // Field of a line by index from zero, or "" past the end
  function automatic string field(input string text, input int index);
    int count = -1;
    int first = 0;
    bit in_field = 1'b0;
    for (int k = 0; k <= text.len(); k++) begin
      bit space = k == text.len() || is_space(text.getc(k));
      if (!space && !in_field) begin
        in_field = 1'b1;
        first = k;
        count++;
      end else if (space && in_field) begin
        in_field = 1'b0;
        if (count == index) return text.substr(first, k - 1);
      end
    end
    return "";
  endfunction

  function automatic bit is_hex(input string text, input int digits);
    if (text.len() != digits) return 1'b0;
    for (int k = 0; k < text.len(); k++) begin
      byte character = text.getc(k);
      if (!((character >= "0" && character <= "9") || (character >= "a" && character <= "f") ||
            (character >= "A" && character <= "F")))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Next line of a vector or script file that is neither blank nor a comment,
  // and its first word. The line is inout, so that at the end of the file it
  // still holds the last line for the error messages.
  function automatic bit next_line(input int fd, inout int line_number, inout string line,
                                   output string word);
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0) continue;
      void'($sscanf(line, "%s", word));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Xorshift generator, so that every BFM has its own reproducible stream
  function automatic logic [31:0] next_random(inout logic [31:0] state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic logic [31:0] seed_state(input int unsigned seed, input logic [31:0] salt);
    logic [31:0] state = seed ^ salt;
    return state == '0 ? 32'h1 : state;
  endfunction

endpackage
