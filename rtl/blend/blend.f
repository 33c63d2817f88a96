${ALB_ROOT}/rtl/blend/alb_zone_blend.sv
