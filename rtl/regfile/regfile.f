${ALB_ROOT}/rtl/regfile/alb_regfile.sv
