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
`define L2K_W             3
`define L2K_NONE          3'd0
`define L2K_PICK          3'd1
`define L2K_INSTALL       3'd2
`define L2K_ANSWER        3'd3
`define L2K_TWRITE        3'd4
`define L2K_BUBBLE        3'd5
`define L2K_WALK          3'd6
`define L2K_MAINT         3'd7

// slot header from select to commit
`define L2H_KIND_LSB      0
`define L2H_TENANT_LSB    3
`define L2H_PSLOT_LSB     6
`define L2H_FLITS_LSB     11
`define L2H_SRC_LSB       13
`define L2H_RID_LSB       17
`define L2H_OP_LSB        24
`define L2H_SEM_LSB       27
`define L2H_SCOPE_LSB     29
`define L2H_LINE_LSB      31
`define L2H_SECT_LSB      64
`define L2H_PTAG_LSB      68
`define L2H_MID_LSB       72
`define L2H_FILLDATA      79
`define L2H_AMO_LSB       80
`define L2H_AMOW          84
`define L2H_W             85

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

`define L2M_N             96
`define L2M_ID_W          7
`define L2M_RSV           32
`define L2M_TGT_N         4

// parked atomic operands
`define L2A_N             8
`define L2A_W             3

// maintenance slot result
`define L2R_W             2
`define L2R_CLEAN         2'd0
`define L2R_DONE          2'd1
`define L2R_RETRY         2'd2

`endif
