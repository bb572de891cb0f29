// Event age order of the output DMA, included inside modules
function automatic is_older;
  input [2:0] age_a;
  input [2:0] age_b;
  reg [2:0] difference;
  begin
    difference = age_b - age_a;
    is_older   = (difference != 3'd0) && !difference[2];
  end
endfunction
