+incdir+rtl/include
rtl/ctrl/wbl_fault_unit.v
rtl/ctrl/wbl_tenant_apply.v
rtl/ctrl/wbl_maint_regs.v
rtl/ctrl/wbl_tenant_counters.v
rtl/ctrl/wbl_tenant_mgr.v
rtl/ctrl/wbl_ctrl.v
