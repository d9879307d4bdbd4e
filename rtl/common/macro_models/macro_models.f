rtl/common/macro_models/hep_macro_model_sp.sv
rtl/common/macro_models/hep_macro_model_1r1w.sv
rtl/common/macro_models/asap7_fakeram.sv
rtl/common/macro_models/asap7_fakeregfile.sv
