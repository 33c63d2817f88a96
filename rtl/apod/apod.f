${ALB_ROOT}/rtl/apod/alb_apod_weight.sv
${ALB_ROOT}/rtl/apod/alb_apod_sum.sv
