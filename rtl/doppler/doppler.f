${ALB_ROOT}/rtl/doppler/alb_doppler_pkg.sv
${ALB_ROOT}/rtl/doppler/alb_doppler_state.sv
${ALB_ROOT}/rtl/doppler/alb_doppler_wall.sv
${ALB_ROOT}/rtl/doppler/alb_doppler_acc.sv
${ALB_ROOT}/rtl/doppler/alb_doppler_norm.sv
${ALB_ROOT}/rtl/doppler/alb_doppler_out.sv
${ALB_ROOT}/rtl/doppler/alb_compound.sv
${ALB_ROOT}/rtl/doppler/alb_compound_cordic.sv
${ALB_ROOT}/rtl/doppler/alb_compound_flush.sv
${ALB_ROOT}/rtl/doppler/alb_doppler.sv
