`ifndef WBL_DEFS_VH
`define WBL_DEFS_VH

// sizes
`define WBL_NUM_SM            16
`define WBL_NUM_SLICE         8
`define WBL_NUM_TENANT        8
`define WBL_NUM_WARP          48
`define WBL_SM_W              4
`define WBL_SLICE_W           3
`define WBL_TENANT_W          3
`define WBL_WARP_W            6

// request channel: flit positions per tenant at a slice ingress, and credits per channel
`define WBL_CHANNEL_FLITS     12

// addresses
`define WBL_ADDR_W            40
`define WBL_LINE_W            33
`define WBL_LOCAL_LINE_W      30
`define WBL_AXI_ADDR_W        37
`define WBL_SECTORS           4
`define WBL_LINE_BYTES        128
`define WBL_LINE_BITS         1024
`define WBL_HALF_BYTES        64
`define WBL_HALF_BITS         512
`define WBL_ATAG_W            4
`define WBL_LINE_ATAG_W       16

// sm port
`define WBL_ID_W              8
`define WBL_OP_W              3
`define WBL_SEM_W             2
`define WBL_SCOPE_W           2
`define WBL_AMO_W             4
`define WBL_STATUS_W          2
`define WBL_MODE_W            2

// op
`define WBL_OP_LOAD           3'd0
`define WBL_OP_STORE          3'd1
`define WBL_OP_ATOMIC         3'd2
`define WBL_OP_TAG_STORE      3'd3
`define WBL_OP_FENCE          3'd4
`define WBL_OP_MARKER         3'd5

// semantics
`define WBL_SEM_RELAXED       2'd0
`define WBL_SEM_ACQUIRE       2'd1
`define WBL_SEM_RELEASE       2'd2
`define WBL_SEM_ACQ_REL       2'd3

// scope
`define WBL_SCOPE_CTA         2'd0
`define WBL_SCOPE_GPU         2'd1
`define WBL_SCOPE_SYS         2'd2

// atomic opcode
`define WBL_AMO_ADD           4'd0
`define WBL_AMO_SMIN          4'd1
`define WBL_AMO_SMAX          4'd2
`define WBL_AMO_UMIN          4'd3
`define WBL_AMO_UMAX          4'd4
`define WBL_AMO_AND           4'd5
`define WBL_AMO_OR            4'd6
`define WBL_AMO_XOR           4'd7
`define WBL_AMO_XCHG          4'd8
`define WBL_AMO_CAS           4'd9
`define WBL_AMO_FADD          4'd10

// response status
`define WBL_ST_OKAY           2'd0
`define WBL_ST_TAG_FAULT      2'd1
`define WBL_ST_BUS_ERROR      2'd2
`define WBL_ST_REQ_ERROR      2'd3

// tag check mode
`define WBL_MODE_OFF          2'd0
`define WBL_MODE_SYNC         2'd1
`define WBL_MODE_ASYNC        2'd2

// request flit: header above data and byte enables
`define WBL_RID_W             7
`define WBL_RQ_BE_LSB         0
`define WBL_RQ_BE_MSB         63
`define WBL_RQ_DATA_LSB       64
`define WBL_RQ_DATA_MSB       575
`define WBL_RQ_PTAG_LSB       576
`define WBL_RQ_PTAG_MSB       579
`define WBL_RQ_TWO            580
`define WBL_RQ_HALF           581
`define WBL_RQ_SECT_LSB       582
`define WBL_RQ_SECT_MSB       585
`define WBL_RQ_LINE_LSB       586
`define WBL_RQ_LINE_MSB       618
`define WBL_RQ_AMOW           619
`define WBL_RQ_AMO_LSB        620
`define WBL_RQ_AMO_MSB        623
`define WBL_RQ_SCOPE_LSB      624
`define WBL_RQ_SCOPE_MSB      625
`define WBL_RQ_SEM_LSB        626
`define WBL_RQ_SEM_MSB        627
`define WBL_RQ_OP_LSB         628
`define WBL_RQ_OP_MSB         630
`define WBL_RQ_WARP_LSB       631
`define WBL_RQ_WARP_MSB       636
`define WBL_RQ_TENANT_LSB     637
`define WBL_RQ_TENANT_MSB     639
`define WBL_RQ_RID_LSB        640
`define WBL_RQ_RID_MSB        646
`define WBL_RQ_SRC_LSB        647
`define WBL_RQ_SRC_MSB        650
`define WBL_REQ_FLIT_W        651

// response flit
`define WBL_RS_DATA_LSB       0
`define WBL_RS_DATA_MSB       511
`define WBL_RS_FATAG_LSB      512
`define WBL_RS_FATAG_MSB      515
`define WBL_RS_FSECT_LSB      516
`define WBL_RS_FSECT_MSB      517
`define WBL_RS_ATAGS_LSB      518
`define WBL_RS_ATAGS_MSB      533
`define WBL_RS_SECT_LSB       534
`define WBL_RS_SECT_MSB       537
`define WBL_RS_LAST           538
`define WBL_RS_HALF           539
`define WBL_RS_STATUS_LSB     540
`define WBL_RS_STATUS_MSB     541
// set with TAG_FAULT when the faulting store was performed
`define WBL_RS_ASYNC          542
`define WBL_RS_RID_LSB        543
`define WBL_RS_RID_MSB        549
`define WBL_RS_DST_LSB        550
`define WBL_RS_DST_MSB        553
`define WBL_RSP_FLIT_W        554

// fault record from an l1
`define WBL_FR_ASYNC          0
`define WBL_FR_OP_LSB         1
`define WBL_FR_OP_MSB         3
`define WBL_FR_ATAG_LSB       4
`define WBL_FR_ATAG_MSB       7
`define WBL_FR_PTAG_LSB       8
`define WBL_FR_PTAG_MSB       11
`define WBL_FR_SCOPE_LSB      12
`define WBL_FR_SCOPE_MSB      13
`define WBL_FR_ADDR_LSB       14
`define WBL_FR_ADDR_MSB       53
`define WBL_FR_WARP_LSB       54
`define WBL_FR_WARP_MSB       59
`define WBL_FR_SM_LSB         60
`define WBL_FR_SM_MSB         63
`define WBL_FR_TENANT_LSB     64
`define WBL_FR_TENANT_MSB     66
`define WBL_FAULT_REC_W       67

// configuration
`define WBL_WEIGHT_W          8
`define WBL_QUOTA_W           7
`define WBL_QUOTA_MAX         68
`define WBL_WAYS_L2           16

// maintenance command
`define WBL_MAINT_OP_FLUSH    1'b0
`define WBL_MAINT_OP_INVAL    1'b1
`define WBL_MAINT_SEL_W       2
`define WBL_MAINT_SEL_ALL     2'd0
`define WBL_MAINT_SEL_TENANT  2'd1
`define WBL_MAINT_SEL_RANGE   2'd2
// axi
`define WBL_AXI_ID_W          8
`define WBL_AXI_DATA_W        512
`define WBL_AXI_STRB_W        64

// host probe
`define WBL_PROBE_ID_W        8

`endif
