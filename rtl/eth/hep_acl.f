rtl/eth/hep_acl.sv
