+incdir+rtl
rtl/ick_admission_decide.v
rtl/ick_admission.v
rtl/ick_lossless.v
dv/checkers/ick_admission_checker.sv
dv/checkers/ick_lossless_checker.sv
dv/unit/admission/tb_admission.sv
