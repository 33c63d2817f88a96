+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
-F ${ALB_ROOT}/rtl/focus/focus.f
${ALB_ROOT}/dv/unit/focus/tb_focus.sv
