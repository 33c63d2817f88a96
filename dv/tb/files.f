-f ${ALB_ROOT}/rtl/alb.f
+incdir+${ALB_ROOT}/dv/tb
${ALB_ROOT}/dv/tb/alb_tb_pkg.sv
${ALB_ROOT}/dv/tb/tb_apb_driver.sv
${ALB_ROOT}/dv/tb/tb_encoder.sv
${ALB_ROOT}/dv/tb/tb_front_end.sv
${ALB_ROOT}/dv/tb/tb_pulser_monitor.sv
${ALB_ROOT}/dv/tb/tb_stream_sink.sv
${ALB_ROOT}/dv/tb/tb_cover.sv
${ALB_ROOT}/dv/tb/tb_top.sv
