package pfd_ram_flip_pkg;

  // request: flip bit 0 of the word that the read number skip after the arming returns, in the
  // first storage array whose path contains pattern, or its parity bit 0 in a flop array
  string pattern = "";
  int skip = 0;
  int generation = 0;
  bit armed = 1'b0;
  bit parity_bit = 1'b0;

  // result
  bit done = 1'b0;
  string flipped_path = "";
  int flipped_address = -1;

  function automatic bit contains(input string text, input string part);
    if (part.len() == 0) return 1'b1;
    for (int index = 0; index + part.len() <= text.len(); index++) begin
      if (text.substr(index, index + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void arm(input string where, input int reads, input bit check_bit);
    pattern = where;
    skip = reads;
    parity_bit = check_bit;
    generation++;
    done = 1'b0;
    flipped_path = "";
    flipped_address = -1;
    armed = 1'b1;
  endfunction

  function automatic void disarm();
    armed = 1'b0;
  endfunction

  function automatic void record(input string path, input int address);
    done = 1'b1;
    flipped_path = path;
    flipped_address = address;
  endfunction

endpackage
