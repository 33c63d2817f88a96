+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/common/alb_sync.sv
-F ${ALB_ROOT}/rtl/scan/scan.f
${ALB_ROOT}/dv/unit/scan/tb_scan.sv
+incdir+${ALB_ROOT}/dv/unit/scan
