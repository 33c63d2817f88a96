+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
-F ${ALB_ROOT}/rtl/tx/tx.f
${ALB_ROOT}/dv/unit/tx/tb_tx.sv
