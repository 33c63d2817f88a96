${ALB_ROOT}/rtl/iq/alb_iq_table_pkg.sv
${ALB_ROOT}/rtl/iq/alb_iq_pkg.sv
${ALB_ROOT}/rtl/iq/alb_iq_mixer.sv
${ALB_ROOT}/rtl/iq/alb_iq_fir.sv
${ALB_ROOT}/rtl/iq/alb_iq_decim.sv
${ALB_ROOT}/rtl/iq/alb_iq_demod.sv
