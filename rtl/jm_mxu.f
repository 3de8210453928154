rtl/jm_pkg.sv
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/cmd/cmd.f
-f rtl/sb/sb.f
-f rtl/axi/axi.f
-f rtl/dma/dma.f
-f rtl/spad/spad.f
-f rtl/seq/seq.f
-f rtl/feed/feed.f
-f rtl/array/array.f
-f rtl/colred/colred.f
-f rtl/acc/acc.f
-f rtl/sfu/sfu.f
-f rtl/vpu/vpu.f
rtl/jm_mxu_top.sv
