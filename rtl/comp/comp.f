${ALB_ROOT}/rtl/comp/alb_comp_filter.sv
${ALB_ROOT}/rtl/comp/alb_comp_corr.sv
${ALB_ROOT}/rtl/comp/alb_pulse_comp.sv
