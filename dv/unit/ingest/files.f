+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/pkg/alb_reg_pkg.sv
-F ${ALB_ROOT}/rtl/ingest/ingest.f
${ALB_ROOT}/dv/unit/ingest/tb_ingest.sv
