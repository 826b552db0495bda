`include "wbl_defs.vh"

// two tenants of four flits each and two SMs; the flits keep one tenant bit and one
// destination bit at their usual places
`undef WBL_NUM_TENANT
`define WBL_NUM_TENANT 2
`undef WBL_TENANT_W
`define WBL_TENANT_W 1
`undef WBL_RQ_TENANT_MSB
`define WBL_RQ_TENANT_MSB `WBL_RQ_TENANT_LSB
`undef WBL_CHANNEL_FLITS
`define WBL_CHANNEL_FLITS 4
`undef WBL_NUM_SM
`define WBL_NUM_SM 2
`undef WBL_SM_W
`define WBL_SM_W 1
`undef WBL_RS_DST_MSB
`define WBL_RS_DST_MSB `WBL_RS_DST_LSB
