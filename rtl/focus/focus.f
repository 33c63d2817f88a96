${ALB_ROOT}/rtl/focus/alb_focus_pkg.sv
${ALB_ROOT}/rtl/focus/alb_focus_root.sv
${ALB_ROOT}/rtl/focus/alb_focus_lane.sv
${ALB_ROOT}/rtl/focus/alb_focus_twoway.sv
${ALB_ROOT}/rtl/focus/alb_focus_law.sv
