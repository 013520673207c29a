-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/cmd/cmd.f
-f rtl/dma/dma.f
-f rtl/spad/spad.f
-f rtl/seq/seq.f
-f rtl/recoder/recoder.f
-f rtl/monitor/monitor.f
-f rtl/dist/dist.f
-f rtl/pe/pe.f
-f rtl/acc/acc.f
-f rtl/vpu/vpu.f
rtl/top/jnp_top.sv
