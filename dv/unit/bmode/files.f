+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
-F ${ALB_ROOT}/rtl/bmode/bmode.f
${ALB_ROOT}/dv/unit/bmode/tb_bmode.sv
