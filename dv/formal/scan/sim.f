-F ${ALB_ROOT}/dv/unit/scan/files.f
${ALB_ROOT}/dv/formal/scan/tb_scan_props.sv
${ALB_ROOT}/dv/formal/scan/tb_scan_bind.sv
