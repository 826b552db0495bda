// included inside a module body, after wbl_defs.vh

// slice of a line address
// the hash reads only the low fifteen bits of the line
/* verilator lint_off UNUSEDSIGNAL */
function [`WBL_SLICE_W-1:0] wbl_slice_of;
  input [`WBL_LINE_W-1:0] line;
  begin
    wbl_slice_of = line[2:0] ^ line[5:3] ^ line[8:6] ^ line[11:9] ^ line[14:12];
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// local line of a line address (the slice drops the three hashed bits)
/* verilator lint_off UNUSEDSIGNAL */
function [`WBL_LOCAL_LINE_W-1:0] wbl_local_of;
  input [`WBL_LINE_W-1:0] line;
  begin
    wbl_local_of = line[`WBL_LINE_W-1:3];
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// line address rebuilt from a slice and its local line
function [`WBL_LINE_W-1:0] wbl_line_of;
  input [`WBL_SLICE_W-1:0] slice;
  input [`WBL_LOCAL_LINE_W-1:0] local_line;
  begin
    wbl_line_of = {local_line,
                   slice ^ local_line[2:0] ^ local_line[5:3] ^ local_line[8:6] ^ local_line[11:9]};
  end
endfunction

// channel-local byte address of a local line's tag line
// the low five bits of the local line select the slot inside the tag line
/* verilator lint_off UNUSEDSIGNAL */
function [`WBL_AXI_ADDR_W-1:0] wbl_tag_line_addr;
  input [`WBL_AXI_ADDR_W-1:0] tag_base;
  input [`WBL_LOCAL_LINE_W-1:0] local_line;
  begin
    wbl_tag_line_addr = tag_base + {
      {(`WBL_AXI_ADDR_W - `WBL_LOCAL_LINE_W - 1) {1'b0}}, local_line[`WBL_LOCAL_LINE_W-1:5], 6'b0
    };
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// tag-cache set from the low twelve bits of a tag-line number. Sets are indexed by a fold
// because address strides of a power of two otherwise put every tag line of a stream in one or
// two sets, and a tenant may hold only one pending line per set.
function [3:0] wbl_tag_set;
  input [11:0] tag_line;
  begin
    wbl_tag_set = tag_line[3:0] ^ tag_line[7:4] ^ tag_line[11:8];
  end
endfunction

// tag-line number rebuilt from a stored address tag and its set
function [24:0] wbl_tag_number;
  input [20:0] atag;
  input [3:0] set;
  begin
    wbl_tag_number = {atag, set ^ atag[3:0] ^ atag[7:4]};
  end
endfunction
