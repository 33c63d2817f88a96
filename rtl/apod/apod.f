${ALB_ROOT}/rtl/apod/alb_apod_sum.sv
