rtl/eth/hep_acl_checker.sv
