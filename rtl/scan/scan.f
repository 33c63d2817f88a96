${ALB_ROOT}/rtl/scan/alb_enc_filter.sv
${ALB_ROOT}/rtl/scan/alb_scan_encoder.sv
${ALB_ROOT}/rtl/scan/alb_scan_walk.sv
${ALB_ROOT}/rtl/scan/alb_scan_seq.sv
