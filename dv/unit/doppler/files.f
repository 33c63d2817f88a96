+incdir+${ALB_ROOT}/rtl/include
+incdir+${ALB_ROOT}/dv/unit/doppler
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/common/alb_ram_2p.sv
-F ${ALB_ROOT}/rtl/doppler/doppler.f
${ALB_ROOT}/dv/unit/doppler/tb_doppler.sv
