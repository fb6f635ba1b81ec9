// Signals of the ring writer and its instance, shared by the kt_dma testbenches
logic                                 clk;
logic                                 rst_n;
kt_global_cfg_t                       global_cfg;
logic                                 stream_valid;
kt_srec_t                             stream_rec;
logic                                 result_valid;
kt_result_t                           result;
logic           [1:0][          31:0] ring_tail;
kt_ring_regs_t  [1:0]                 ring_regs;
logic           [1:0]                 ring_wm;
logic           [1:0]                 ring_ovf;
logic                                 dma_err;
logic                                 awvalid;
logic                                 awready;
logic           [  AXI_ID_W-1:0]      awid;
logic           [AXI_ADDR_W-1:0]      awaddr;
logic           [           7:0]      awlen;
logic           [           2:0]      awsize;
logic           [           1:0]      awburst;
logic                                 awlock;
logic           [           3:0]      awcache;
logic           [           2:0]      awprot;
logic                                 wvalid;
logic                                 wready;
logic           [AXI_DATA_W-1:0]      wdata;
logic           [AXI_DATA_W/8-1:0]    wstrb;
logic                                 wlast;
logic                                 bvalid;
logic                                 bready;
logic           [  AXI_ID_W-1:0]      bid;
logic           [           1:0]      bresp;

kt_dma u_dma (
  .clk_i         (clk),
  .rst_ni        (rst_n),
  .global_cfg_i  (global_cfg),
  .stream_valid_i(stream_valid),
  .stream_rec_i  (stream_rec),
  .result_valid_i(result_valid),
  .result_i      (result),
  .ring_tail_i   (ring_tail),
  .ring_regs_o   (ring_regs),
  .ring_wm_o     (ring_wm),
  .ring_ovf_o    (ring_ovf),
  .dma_err_o     (dma_err),
  .awvalid_o     (awvalid),
  .awready_i     (awready),
  .awid_o        (awid),
  .awaddr_o      (awaddr),
  .awlen_o       (awlen),
  .awsize_o      (awsize),
  .awburst_o     (awburst),
  .awlock_o      (awlock),
  .awcache_o     (awcache),
  .awprot_o      (awprot),
  .wvalid_o      (wvalid),
  .wready_i      (wready),
  .wdata_o       (wdata),
  .wstrb_o       (wstrb),
  .wlast_o       (wlast),
  .bvalid_i      (bvalid),
  .bready_o      (bready),
  .bid_i         (bid),
  .bresp_i       (bresp)
);
