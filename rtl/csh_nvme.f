+incdir+rtl/include
-f rtl/common/csh_common.f
-f rtl/regs/csh_regs.f
-f rtl/qctx/csh_qctx.f
-f rtl/fetch/csh_fetch.f
-f rtl/cmd/csh_cmd.f
-f rtl/prp/csh_prp.f
-f rtl/dma/csh_dma.f
-f rtl/be/csh_be.f
-f rtl/cpl/csh_cpl.f
-f rtl/irq/csh_irq.f
-f rtl/fw/csh_fw.f
rtl/csh_nvme.v
