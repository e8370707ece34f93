+define+MGD_CFG_PNR
rtl/mgd_pkg.sv
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/table/table.f
-f rtl/buffer/buffer.f
-f rtl/parser/parser.f
-f rtl/flow/flow.f
-f rtl/dispatch/dispatch.f
-f rtl/verdict/verdict.f
-f rtl/engine/engine.f
-f rtl/release/release.f
-f rtl/alert/alert.f
rtl/top/mgd_carry_pacer.sv
rtl/top/mgd_top_glue.sv
rtl/top/mgd_top.sv
