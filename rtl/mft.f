rtl/mft_pkg.sv
-f rtl/common.f
-f rtl/intake.f
-f rtl/hazard.f
-f rtl/xlate.f
-f rtl/axi.f
-f rtl/place.f
-f rtl/journal_ckpt.f
-f rtl/journal.f
-f rtl/blkmgr.f
-f rtl/gc.f
-f rtl/sched.f
-f rtl/regs.f
-f rtl/rebuild.f
-f rtl/wear.f
-f rtl/errh.f
rtl/mft_top.sv
