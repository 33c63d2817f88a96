${ALB_ROOT}/rtl/regfile/alb_regfile_divider.sv
${ALB_ROOT}/rtl/regfile/alb_regfile_scan.sv
${ALB_ROOT}/rtl/regfile/alb_regfile_commit.sv
${ALB_ROOT}/rtl/regfile/alb_regfile_events.sv
${ALB_ROOT}/rtl/regfile/alb_regfile_tables.sv
${ALB_ROOT}/rtl/regfile/alb_regfile_decode.sv
${ALB_ROOT}/rtl/regfile/alb_regfile.sv
