// RAM read data scramble

// Flip a random nonzero pattern into a word. The macros leave their read
// data undefined after a cycle without a read, so the wrappers scramble it
// there in simulation, and a word kept in the read data then fails a test.
function [WIDTH-1:0] read_scramble;
  input [WIDTH-1:0] word;
  reg   [WIDTH-1:0] pattern;
  reg   [     31:0] draw;
  integer           index;
  begin
    draw = 32'd0;
    for (index = 0; index < WIDTH; index = index + 1) begin
      if (index % 32 == 0) begin
        draw = $random;
      end
      pattern[index] = draw[index%32];
    end
    if (pattern == {WIDTH{1'b0}}) begin
      pattern[0] = 1'b1;
    end
    read_scramble = word ^ pattern;
  end
endfunction
