+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/common/alb_sync.sv
-F ${ALB_ROOT}/rtl/scan/scan.f
${ALB_ROOT}/dv/formal/scan/tb_scan_props.sv
${ALB_ROOT}/dv/formal/scan/tb_formal_scan.sv
