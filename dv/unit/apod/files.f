+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
-F ${ALB_ROOT}/rtl/apod/apod.f
${ALB_ROOT}/dv/unit/apod/tb_apod.sv
