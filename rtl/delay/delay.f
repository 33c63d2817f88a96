${ALB_ROOT}/rtl/delay/alb_delay_mem.sv
