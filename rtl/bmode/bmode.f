${ALB_ROOT}/rtl/bmode/alb_bmode_pkg.sv
${ALB_ROOT}/rtl/bmode/alb_bmode_lane.sv
${ALB_ROOT}/rtl/bmode/alb_bmode.sv
