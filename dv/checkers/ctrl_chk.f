dv/checkers/wbl_tenant_mgr_chk.sv
dv/checkers/wbl_fault_unit_chk.sv
