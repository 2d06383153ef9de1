+incdir+rtl/include
-f rtl/common/common.f
-f rtl/kb/kb.f
-f rtl/re/re.f
-f rtl/ss/ss.f
-f rtl/bv/bv.f
-f rtl/pr/pr.f
-f rtl/at/at.f
-f rtl/ro/ro.f
-f rtl/sh/sh.f
-f rtl/ue/ue.f
-f rtl/ct/ct.f
-f rtl/sr/sr.f
-f rtl/rg/rg.f
-f rtl/top/top.f
