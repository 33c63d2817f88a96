${ALB_ROOT}/rtl/comp/alb_pulse_comp.sv
