${ALB_ROOT}/rtl/focus/alb_focus_law.sv
