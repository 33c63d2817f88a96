${ALB_ROOT}/rtl/iq/alb_iq_demod.sv
