// Kalaupapa-FFTS spectrometer top level.
module kfs_top
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // ADC lanes
    input kfs_sample_lanes_t adc_x_data,
    input logic              adc_x_valid,
    input kfs_sample_lanes_t adc_y_data,
    input logic              adc_y_valid,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // AXI4 master, write channels
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic [             3:0] m_axi_awqos,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    // AXI4 master, read channels, held inactive
    /* verilator lint_off UNUSEDSIGNAL */
    // The read channels are ports of the standard interface that the block never uses.
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // Timing and status
    input  logic pps,          // retimed to clk by the board, registered once here
    output logic noise_diode,
    output logic irq
);

  // ELABORATION CHECKS
  if (LOG2_POINTS < LOG2_POINTS_MIN || LOG2_POINTS > LOG2_POINTS_MAX) begin : g_size_check
    $error("LOG2_POINTS must lie in %0d to %0d", LOG2_POINTS_MIN, LOG2_POINTS_MAX);
  end

  // The header layout is shared with software, so its size is checked here
  if ($bits(kfs_header_t) != HEADER_W) begin : g_header_size_check
    $error("kfs_header_t is not %0d bits", HEADER_W);
  end

  // RESET
  logic rst_sync_n;

  kfs_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // CONTROL TO UNITS
  kfs_cfg_t                                         ctrl_units_cfg;
  kfs_ingress_live_t                                ctrl_ingress_live;
  kfs_ring_cfg_t        [          RINGS-1:0]       ctrl_dma_ring;
  logic                                             ctrl_ingress_start;
  logic                                             ctrl_ingress_stop;
  logic                                             ctrl_ingress_commit_armed;
  logic                 [     SPECTRUM_W-1:0]       ctrl_ingress_commit_spectrum;
  logic                 [    PPS_COUNT_W-1:0]       ctrl_ingress_pps_count;
  logic                 [SAMPLE_OFFSET_W-1:0]       ctrl_ingress_sample_offset;
  kfs_table_req_t                                   ctrl_units_table_req;

  // UNITS TO CONTROL
  logic                                             ingress_ctrl_running;
  logic                 [     SPECTRUM_W-1:0]       ingress_ctrl_spectrum;
  logic                                             ingress_ctrl_commit_taken;
  logic                 [ CONFIG_COUNT_W-1:0]       ingress_ctrl_config_count;
  logic                                             ingress_ctrl_spectrum_event;
  logic                                             ingress_ctrl_zero_filled_event;
  logic                 [                4:0]       ingress_ctrl_overrange_event;
  logic                                             ingress_ctrl_pattern_error_event;
  kfs_table_rsp_t                                   ingress_ctrl_table_rsp;
  kfs_table_rsp_t                                   pfb_ctrl_table_rsp;
  logic                 [ FFT_STAGES_MAX-1:0]       fft_ctrl_overflow;
  logic                                             fft_ctrl_spectrum_overflow;
  logic                                             stokes_ctrl_saturation_event;
  logic                 [                4:0]       sk_ctrl_flagged_event;
  logic                 [ CONFIG_COUNT_W-1:0]       filterbank_ctrl_config_count;
  kfs_table_rsp_t                                   filterbank_ctrl_table_rsp;
  logic                 [          RINGS-1:0][31:0] dma_ctrl_head;
  logic                 [          RINGS-1:0]       dma_ctrl_irq;
  logic                 [          RINGS-1:0]       dma_ctrl_published_event;
  logic                 [          RINGS-1:0]       dma_ctrl_dropped_event;
  logic                                             dma_ctrl_axi_error_event;
  logic                                             dma_ctrl_axi_halted;
  logic                                             chain_busy;

  // TRANSIENT SEARCH AND CONTROL
  logic                                             ctrl_dedisp_stopped;
  logic                 [               12:0]       ctrl_dedisp_curve_count;
  logic                                             ctrl_dedisp_pop;
  kfs_table_rsp_t                                   dedisp_ctrl_table_rsp;
  kfs_search_entry_t                                dedisp_ctrl_head;
  logic                 [                6:0]       dedisp_ctrl_level;
  logic                                             dedisp_ctrl_candidate_event;
  logic                                             dedisp_ctrl_dropped_event;
  logic                                             dedisp_ctrl_refused_event;
  logic                                             dedisp_ctrl_searching;
  kfs_search_reason_e                               dedisp_ctrl_reason;

  // SIGNAL PATH
  kfs_frame_t                                       ingress_pfb_frame;
  kfs_sample_lanes_t                                ingress_pfb_x;
  kfs_sample_lanes_t                                ingress_pfb_y;
  kfs_frame_t                                       pfb_fft_frame;
  kfs_complex_lanes_t                               pfb_fft_data;
  kfs_frame_t                                       fft_separate_frame;
  kfs_complex_lanes_t                               fft_separate_data;
  kfs_frame_t                                       separate_stokes_frame;
  kfs_channels_t                                    separate_stokes_x;
  kfs_channels_t                                    separate_stokes_y;
  kfs_frame_t                                       stokes_sk_frame;
  kfs_stokes_channels_t                             stokes_sk_data;
  kfs_release_t                                     sk_integrator_release;
  kfs_frame_t                                       sk_filterbank_frame;
  kfs_power_channels_t                              sk_filterbank_power;
  kfs_record_ctrl_t                                 integrator_dma_ctrl;
  kfs_dump_data_t                                   integrator_dma_data;
  kfs_header_t                                      integrator_dma_header;
  logic                                             fft_busy;
  logic                                             separate_busy;
  logic                                             integrator_busy;
  kfs_record_ctrl_t                                 filterbank_dma_ctrl;
  logic                 [     AXI_DATA_W-1:0]       filterbank_dma_data;
  kfs_header_t                                      filterbank_dma_header;
  logic                                             filterbank_busy;
  kfs_fb_value_t                                    filterbank_dedisp_value;
  kfs_overlay_req_t                                 dedisp_filterbank_overlay;
  kfs_overlay_rsp_t                                 filterbank_dedisp_overlay;

  // The chain is busy while any frame or record is still in flight. The search
  // adds nothing, because its run ends inside the filterbank's busy time.
  assign chain_busy = ingress_pfb_frame.valid | pfb_fft_frame.valid | fft_busy
                    | fft_separate_frame.valid | separate_busy | separate_stokes_frame.valid
                    | stokes_sk_frame.valid | sk_filterbank_frame.valid | integrator_busy
                    | filterbank_busy;

  // INGRESS
  kfs_ingress #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_ingress (
      .clk                             (clk),
      .rst_n                           (rst_sync_n),
      .adc_x_data                      (adc_x_data),
      .adc_x_valid                     (adc_x_valid),
      .adc_y_data                      (adc_y_data),
      .adc_y_valid                     (adc_y_valid),
      .cfg                             (ctrl_units_cfg),
      .live                            (ctrl_ingress_live),
      .ctrl_ingress_start              (ctrl_ingress_start),
      .ctrl_ingress_stop               (ctrl_ingress_stop),
      .ctrl_ingress_commit_armed       (ctrl_ingress_commit_armed),
      .ctrl_ingress_commit_spectrum    (ctrl_ingress_commit_spectrum),
      .ctrl_ingress_pps_count          (ctrl_ingress_pps_count),
      .ctrl_ingress_sample_offset      (ctrl_ingress_sample_offset),
      .ingress_ctrl_running            (ingress_ctrl_running),
      .ingress_ctrl_spectrum           (ingress_ctrl_spectrum),
      .ingress_ctrl_commit_taken       (ingress_ctrl_commit_taken),
      .ingress_ctrl_config_count       (ingress_ctrl_config_count),
      .ingress_ctrl_spectrum_event     (ingress_ctrl_spectrum_event),
      .ingress_ctrl_zero_filled_event  (ingress_ctrl_zero_filled_event),
      .ingress_ctrl_overrange_event    (ingress_ctrl_overrange_event),
      .ingress_ctrl_pattern_error_event(ingress_ctrl_pattern_error_event),
      .table_req                       (ctrl_units_table_req),
      .table_rsp                       (ingress_ctrl_table_rsp),
      .noise_diode                     (noise_diode),
      .ingress_pfb_frame               (ingress_pfb_frame),
      .ingress_pfb_x                   (ingress_pfb_x),
      .ingress_pfb_y                   (ingress_pfb_y)
  );

  // POLYPHASE FIR
  kfs_pfb #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_pfb (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ingress_pfb_frame(ingress_pfb_frame),
      .ingress_pfb_x    (ingress_pfb_x),
      .ingress_pfb_y    (ingress_pfb_y),
      .table_req        (ctrl_units_table_req),
      .table_rsp        (pfb_ctrl_table_rsp),
      .pfb_fft_frame    (pfb_fft_frame),
      .pfb_fft_data     (pfb_fft_data)
  );

  // FFT
  kfs_fft #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_fft (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cfg               (ctrl_units_cfg),
      .pfb_fft_frame     (pfb_fft_frame),
      .pfb_fft_data      (pfb_fft_data),
      .fft_separate_frame(fft_separate_frame),
      .fft_separate_data (fft_separate_data),
      .fft_ctrl_overflow (fft_ctrl_overflow),
      .fft_busy          (fft_busy)
  );

  // A spectrum's own overflow bit is on its output frame_end beat, so control
  // counts spectra there rather than the per-stage pulses.
  assign fft_ctrl_spectrum_overflow = fft_separate_frame.valid & fft_separate_frame.frame_end
                                    & fft_separate_frame.status.fft_overflow;

  // REORDER AND SEPARATION
  kfs_separate #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_separate (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .fft_separate_frame   (fft_separate_frame),
      .fft_separate_data    (fft_separate_data),
      .separate_stokes_frame(separate_stokes_frame),
      .separate_stokes_x    (separate_stokes_x),
      .separate_stokes_y    (separate_stokes_y),
      .separate_busy        (separate_busy)
  );

  // STOKES
  kfs_stokes u_stokes (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .cfg                         (ctrl_units_cfg),
      .separate_stokes_frame       (separate_stokes_frame),
      .separate_stokes_x           (separate_stokes_x),
      .separate_stokes_y           (separate_stokes_y),
      .stokes_sk_frame             (stokes_sk_frame),
      .stokes_sk_data              (stokes_sk_data),
      .stokes_ctrl_saturation_event(stokes_ctrl_saturation_event)
  );

  // SPECTRAL KURTOSIS
  kfs_sk #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_sk (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .cfg                  (ctrl_units_cfg),
      .stokes_sk_frame      (stokes_sk_frame),
      .stokes_sk_data       (stokes_sk_data),
      .sk_integrator_release(sk_integrator_release),
      .sk_filterbank_frame  (sk_filterbank_frame),
      .sk_filterbank_power  (sk_filterbank_power),
      .sk_ctrl_flagged_event(sk_ctrl_flagged_event)
  );

  // LONG INTEGRATOR
  kfs_integrator #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_integrator (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sk_integrator_release(sk_integrator_release),
      .integrator_dma_ctrl  (integrator_dma_ctrl),
      .integrator_dma_data  (integrator_dma_data),
      .integrator_dma_header(integrator_dma_header),
      .integrator_busy      (integrator_busy)
  );

  // FILTERBANK
  kfs_filterbank #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_filterbank (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .cfg                         (ctrl_units_cfg),
      .sk_filterbank_frame         (sk_filterbank_frame),
      .sk_filterbank_power         (sk_filterbank_power),
      .table_req                   (ctrl_units_table_req),
      .table_rsp                   (filterbank_ctrl_table_rsp),
      .filterbank_dma_ctrl         (filterbank_dma_ctrl),
      .filterbank_dma_data         (filterbank_dma_data),
      .filterbank_dma_header       (filterbank_dma_header),
      .filterbank_ctrl_config_count(filterbank_ctrl_config_count),
      .filterbank_busy             (filterbank_busy),
      .filterbank_dedisp_value     (filterbank_dedisp_value),
      .dedisp_filterbank_overlay   (dedisp_filterbank_overlay),
      .filterbank_dedisp_overlay   (filterbank_dedisp_overlay)
  );

  // TRANSIENT SEARCH
  kfs_dedisp #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_dedisp (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .cfg                        (ctrl_units_cfg),
      .filterbank_dedisp_value    (filterbank_dedisp_value),
      .dedisp_filterbank_overlay  (dedisp_filterbank_overlay),
      .filterbank_dedisp_overlay  (filterbank_dedisp_overlay),
      .table_req                  (ctrl_units_table_req),
      .dedisp_ctrl_table_rsp      (dedisp_ctrl_table_rsp),
      .ctrl_dedisp_stopped        (ctrl_dedisp_stopped),
      .ctrl_dedisp_curve_count    (ctrl_dedisp_curve_count),
      .ctrl_dedisp_pop            (ctrl_dedisp_pop),
      .dedisp_ctrl_head           (dedisp_ctrl_head),
      .dedisp_ctrl_level          (dedisp_ctrl_level),
      .dedisp_ctrl_candidate_event(dedisp_ctrl_candidate_event),
      .dedisp_ctrl_dropped_event  (dedisp_ctrl_dropped_event),
      .dedisp_ctrl_refused_event  (dedisp_ctrl_refused_event),
      .dedisp_ctrl_searching      (dedisp_ctrl_searching),
      .dedisp_ctrl_reason         (dedisp_ctrl_reason)
  );

  // OUTPUT DMA
  kfs_dma #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_dma (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ring                    (ctrl_dma_ring),
      .integrator_dma_ctrl     (integrator_dma_ctrl),
      .integrator_dma_data     (integrator_dma_data),
      .integrator_dma_header   (integrator_dma_header),
      .filterbank_dma_ctrl     (filterbank_dma_ctrl),
      .filterbank_dma_data     (filterbank_dma_data),
      .filterbank_dma_header   (filterbank_dma_header),
      .dma_ctrl_head           (dma_ctrl_head),
      .dma_ctrl_irq            (dma_ctrl_irq),
      .dma_ctrl_published_event(dma_ctrl_published_event),
      .dma_ctrl_dropped_event  (dma_ctrl_dropped_event),
      .dma_ctrl_axi_error_event(dma_ctrl_axi_error_event),
      .dma_ctrl_axi_halted     (dma_ctrl_axi_halted),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_awid              (m_axi_awid),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_awlen             (m_axi_awlen),
      .m_axi_awsize            (m_axi_awsize),
      .m_axi_awburst           (m_axi_awburst),
      .m_axi_awlock            (m_axi_awlock),
      .m_axi_awcache           (m_axi_awcache),
      .m_axi_awprot            (m_axi_awprot),
      .m_axi_awqos             (m_axi_awqos),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (m_axi_wready),
      .m_axi_wdata             (m_axi_wdata),
      .m_axi_wstrb             (m_axi_wstrb),
      .m_axi_wlast             (m_axi_wlast),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready),
      .m_axi_bid               (m_axi_bid),
      .m_axi_bresp             (m_axi_bresp)
  );

  // The block never reads host memory
  assign m_axi_arvalid = 1'b0;
  assign m_axi_arid    = '0;
  assign m_axi_araddr  = '0;
  assign m_axi_arlen   = '0;
  assign m_axi_arsize  = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot  = '0;
  assign m_axi_arqos   = '0;
  assign m_axi_rready  = 1'b1;

  // CONTROL
  kfs_ctrl #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_ctrl (
      .clk                             (clk),
      .rst_n                           (rst_sync_n),
      .apb_psel                        (apb_psel),
      .apb_penable                     (apb_penable),
      .apb_pwrite                      (apb_pwrite),
      .apb_paddr                       (apb_paddr),
      .apb_pwdata                      (apb_pwdata),
      .apb_pstrb                       (apb_pstrb),
      .apb_pprot                       (apb_pprot),
      .apb_prdata                      (apb_prdata),
      .apb_pready                      (apb_pready),
      .apb_pslverr                     (apb_pslverr),
      .pps                             (pps),
      .irq                             (irq),
      .ctrl_units_cfg                  (ctrl_units_cfg),
      .ctrl_ingress_live               (ctrl_ingress_live),
      .ctrl_dma_ring                   (ctrl_dma_ring),
      .ctrl_ingress_start              (ctrl_ingress_start),
      .ctrl_ingress_stop               (ctrl_ingress_stop),
      .ctrl_ingress_commit_armed       (ctrl_ingress_commit_armed),
      .ctrl_ingress_commit_spectrum    (ctrl_ingress_commit_spectrum),
      .ctrl_ingress_pps_count          (ctrl_ingress_pps_count),
      .ctrl_ingress_sample_offset      (ctrl_ingress_sample_offset),
      .ctrl_units_table_req            (ctrl_units_table_req),
      .ingress_ctrl_running            (ingress_ctrl_running),
      .ingress_ctrl_spectrum           (ingress_ctrl_spectrum),
      .ingress_ctrl_commit_taken       (ingress_ctrl_commit_taken),
      .ingress_ctrl_config_count       (ingress_ctrl_config_count),
      .ingress_ctrl_spectrum_event     (ingress_ctrl_spectrum_event),
      .ingress_ctrl_zero_filled_event  (ingress_ctrl_zero_filled_event),
      .ingress_ctrl_overrange_event    (ingress_ctrl_overrange_event),
      .ingress_ctrl_pattern_error_event(ingress_ctrl_pattern_error_event),
      .ingress_ctrl_table_rsp          (ingress_ctrl_table_rsp),
      .pfb_ctrl_table_rsp              (pfb_ctrl_table_rsp),
      .filterbank_ctrl_table_rsp       (filterbank_ctrl_table_rsp),
      .fft_ctrl_overflow               (fft_ctrl_overflow),
      .fft_ctrl_spectrum_overflow      (fft_ctrl_spectrum_overflow),
      .stokes_ctrl_saturation_event    (stokes_ctrl_saturation_event),
      .sk_ctrl_flagged_event           (sk_ctrl_flagged_event),
      .filterbank_ctrl_config_count    (filterbank_ctrl_config_count),
      .dma_ctrl_head                   (dma_ctrl_head),
      .dma_ctrl_irq                    (dma_ctrl_irq),
      .dma_ctrl_published_event        (dma_ctrl_published_event),
      .dma_ctrl_dropped_event          (dma_ctrl_dropped_event),
      .dma_ctrl_axi_error_event        (dma_ctrl_axi_error_event),
      .dma_ctrl_axi_halted             (dma_ctrl_axi_halted),
      .chain_busy                      (chain_busy),
      .ctrl_dedisp_stopped             (ctrl_dedisp_stopped),
      .ctrl_dedisp_curve_count         (ctrl_dedisp_curve_count),
      .ctrl_dedisp_pop                 (ctrl_dedisp_pop),
      .dedisp_ctrl_table_rsp           (dedisp_ctrl_table_rsp),
      .dedisp_ctrl_head                (dedisp_ctrl_head),
      .dedisp_ctrl_level               (dedisp_ctrl_level),
      .dedisp_ctrl_candidate_event     (dedisp_ctrl_candidate_event),
      .dedisp_ctrl_dropped_event       (dedisp_ctrl_dropped_event),
      .dedisp_ctrl_refused_event       (dedisp_ctrl_refused_event),
      .dedisp_ctrl_searching           (dedisp_ctrl_searching),
      .dedisp_ctrl_reason              (dedisp_ctrl_reason)
  );

endmodule
