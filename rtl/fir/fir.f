${ALB_ROOT}/rtl/fir/alb_fir_bank.sv
