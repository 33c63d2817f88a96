+incdir+${ALB_ROOT}/rtl/include
+define+ALB_RAM_MACROS
+define+FUNCTIONAL
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/common/alb_ram_1p.sv
${ALB_ROOT}/rtl/common/alb_ram_2p.sv
-y ${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
+libext+.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
${ALB_ROOT}/dv/unit/ram/tb_ram.sv
