+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/pkg/alb_reg_pkg.sv
${ALB_ROOT}/rtl/common/alb_sync.sv
${ALB_ROOT}/rtl/common/alb_ram_1p.sv
${ALB_ROOT}/rtl/common/alb_ram_2p.sv
-F ${ALB_ROOT}/rtl/regfile/regfile.f
-F ${ALB_ROOT}/rtl/scan/scan.f
-F ${ALB_ROOT}/rtl/tx/tx.f
-F ${ALB_ROOT}/rtl/ingest/ingest.f
-F ${ALB_ROOT}/rtl/focus/focus.f
-F ${ALB_ROOT}/rtl/delay/delay.f
-F ${ALB_ROOT}/rtl/fir/fir.f
-F ${ALB_ROOT}/rtl/apod/apod.f
-F ${ALB_ROOT}/rtl/comp/comp.f
-F ${ALB_ROOT}/rtl/blend/blend.f
-F ${ALB_ROOT}/rtl/iq/iq.f
-F ${ALB_ROOT}/rtl/doppler/doppler.f
-F ${ALB_ROOT}/rtl/bmode/bmode.f
-F ${ALB_ROOT}/rtl/packer/packer.f
${ALB_ROOT}/rtl/alb_top.sv
