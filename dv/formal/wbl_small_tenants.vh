`include "wbl_defs.vh"

// two tenants of four flits each; the request flit keeps one tenant bit at its usual place
`undef WBL_NUM_TENANT
`define WBL_NUM_TENANT 2
`undef WBL_TENANT_W
`define WBL_TENANT_W 1
`undef WBL_RQ_TENANT_MSB
`define WBL_RQ_TENANT_MSB `WBL_RQ_TENANT_LSB
`undef WBL_CHANNEL_FLITS
`define WBL_CHANNEL_FLITS 4
