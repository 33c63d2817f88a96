${ALB_ROOT}/rtl/fir/alb_fir_lane.sv
${ALB_ROOT}/rtl/fir/alb_fir_bank.sv
