+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_ram_2p.sv
-f dv/models/models.f
rtl/kt_dma_fifo.sv
rtl/kt_dma_intake.sv
rtl/kt_dma_pack.sv
rtl/kt_dma_ring.sv
rtl/kt_dma.sv
+incdir+dv/unit/kt_dma/
dv/unit/kt_dma/tb_kt_dma.sv
