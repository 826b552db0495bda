// included inside a module body, after wbl_defs.vh

// sectors whose allocation tag differs from a pointer tag
function [3:0] tag_mismatch;
  input [15:0] atags;
  input [3:0] tag;
  integer m;
  begin
    for (m = 0; m < 4; m = m + 1) begin
      tag_mismatch[m] = (atags[4*m+:4] != tag);
    end
  end
endfunction

function [1:0] first_sector;
  input [3:0] mask;
  begin
    casez (mask)
      4'b???1: first_sector = 2'd0;
      4'b??10: first_sector = 2'd1;
      4'b?100: first_sector = 2'd2;
      default: first_sector = 2'd3;
    endcase
  end
endfunction

// response flits of a sector mask, one per half line
function [1:0] sector_flits;
  input [3:0] mask;
  begin
    sector_flits = {1'b0, |mask[1:0]} + {1'b0, |mask[3:2]};
  end
endfunction
