`ifndef WBL_L2_FIELDS_VH
`define WBL_L2_FIELDS_VH

// tag ram entry
`define L2E_TAG_W         22
`define L2E_TAG_LSB       0
`define L2E_OWNER_LSB     22
`define L2E_VALID_LSB     25
`define L2E_DIRTY_LSB     29
`define L2E_ATAGS_LSB     33
`define L2E_SYS           49
`define L2E_EPOCH         50
`define L2E_PEND          51
`define L2E_W             52

// slot kinds
`define L2K_W             4
`define L2K_NONE          4'd0
`define L2K_PICK          4'd1
`define L2K_INSTALL       4'd2
`define L2K_ANSWER        4'd3
`define L2K_BUBBLE        4'd5
`define L2K_WALK          4'd6
`define L2K_MAINT         4'd7
`define L2K_PROBE         4'd8
`define L2K_TALLOC        4'd9
`define L2K_MARKER        4'd10

// slot header from select to commit
`define L2H_KIND_LSB      0
`define L2H_TENANT_LSB    4
`define L2H_PSLOT_LSB     7
`define L2H_FLITS_LSB     12
`define L2H_SRC_LSB       14
`define L2H_RID_LSB       18
`define L2H_OP_LSB        25
`define L2H_SEM_LSB       28
`define L2H_SCOPE_LSB     30
`define L2H_LINE_LSB      32
`define L2H_SECT_LSB      65
`define L2H_PTAG_LSB      69
`define L2H_MID_LSB       73
`define L2H_FILLDATA      80
`define L2H_AMO_LSB       81
`define L2H_AMOW          85
`define L2H_W             86

// mshr target slot
`define L2T_SRC_LSB       0
`define L2T_RID_LSB       4
`define L2T_TENANT_LSB    11
`define L2T_SECT_LSB      14
`define L2T_CHK           18
`define L2T_PTAG_LSB      19
`define L2T_AMO           23
`define L2T_WBB           24
`define L2T_SLOT_LSB      25
`define L2T_W             28

// channel wait reasons
`define L2W_W             8
`define L2W_NOW           0
`define L2W_EGRESS        1
`define L2W_WBB           2
`define L2W_MSHR          3
`define L2W_LINE          4
`define L2W_TAG           5
`define L2W_WRITES        6
`define L2W_WALK          7

// mshr tag state at allocation or retry
`define L2TS_OK           2'd0
`define L2TS_OWN          2'd1
`define L2TS_FOREIGN      2'd2
`define L2TS_WAIT         2'd3

`define L2M_N             96
`define L2M_ID_W          7
`define L2M_RSV           32
`define L2M_TGT_N         4

// host probe entries
`define L2P_N             4
`define L2P_W             2

// parked atomic operands
`define L2A_N             8
`define L2A_W             3

// maintenance slot result
`define L2R_W             2
`define L2R_CLEAN         2'd0
`define L2R_DONE          2'd1
`define L2R_RETRY         2'd2
`define L2R_STALE         2'd3

`endif
