// Reset check of a synthesized netlist started from X, with every input held low.
`timescale 1ns / 1ps
module kfs_xcheck_tb;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle;
  integer unknown_cycles;

  localparam NAME_CHARS = 24;

  always #1.302 clk = !clk;

  // DESIGN
`ifdef KFS_XCHECK_TOP
  wire apb_pready;
  wire apb_pslverr;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire noise_diode;
  wire irq;

  kfs_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_x_data   (64'd0),
      .adc_x_valid  (1'b0),
      .adc_y_data   (64'd0),
      .adc_y_valid  (1'b0),
      .apb_psel     (1'b0),
      .apb_penable  (1'b0),
      .apb_pwrite   (1'b0),
      .apb_paddr    (16'd0),
      .apb_pwdata   (32'd0),
      .apb_pstrb    (4'd0),
      .apb_pprot    (3'd0),
      .apb_prdata   (),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (1'b0),
      .m_axi_bresp  (2'd0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arqos  (),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (1'b0),
      .m_axi_rdata  (128'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .pps          (1'b0),
      .noise_diode  (noise_diode),
      .irq          (irq)
  );

  localparam CONTROLS = 9;
  wire [CONTROLS-1:0] control = {
    noise_diode,
    irq,
    apb_pready,
    apb_pslverr,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };
  wire [CONTROLS*NAME_CHARS*8-1:0] control_names = {
    "noise_diode             ",
    "irq                     ",
    "apb_pready              ",
    "apb_pslverr             ",
    "m_axi_awvalid           ",
    "m_axi_wvalid            ",
    "m_axi_bready            ",
    "m_axi_arvalid           ",
    "m_axi_rready            "
  };
`elsif KFS_XCHECK_CTRL
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire ingress_start;
  wire ingress_stop;
  wire commit_armed;
  wire [55:0] table_request;

  kfs_ctrl dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .apb_psel                        (1'b0),
      .apb_penable                     (1'b0),
      .apb_pwrite                      (1'b0),
      .apb_paddr                       (16'd0),
      .apb_pwdata                      (32'd0),
      .apb_pstrb                       (4'd0),
      .apb_pprot                       (3'd0),
      .apb_prdata                      (),
      .apb_pready                      (apb_pready),
      .apb_pslverr                     (apb_pslverr),
      .pps                             (1'b0),
      .irq                             (irq),
      .ctrl_units_cfg                  (),
      .ctrl_ingress_live               (),
      .ctrl_dma_ring                   (),
      .ctrl_ingress_start              (ingress_start),
      .ctrl_ingress_stop               (ingress_stop),
      .ctrl_ingress_commit_armed       (commit_armed),
      .ctrl_ingress_commit_spectrum    (),
      .ctrl_ingress_pps_count          (),
      .ctrl_ingress_sample_offset      (),
      .ctrl_units_table_req            (table_request),
      .ingress_ctrl_running            (1'b0),
      .ingress_ctrl_spectrum           (48'd0),
      .ingress_ctrl_commit_taken       (1'b0),
      .ingress_ctrl_config_count       (16'd0),
      .ingress_ctrl_spectrum_event     (1'b0),
      .ingress_ctrl_zero_filled_event  (1'b0),
      .ingress_ctrl_overrange_event    (5'd0),
      .ingress_ctrl_pattern_error_event(1'b0),
      .ingress_ctrl_table_rsp          (34'd0),
      .pfb_ctrl_table_rsp              (34'd0),
      .filterbank_ctrl_table_rsp       (34'd0),
      .fft_ctrl_overflow               (17'd0),
      .fft_ctrl_spectrum_overflow      (1'b0),
      .stokes_ctrl_saturation_event    (1'b0),
      .sk_ctrl_flagged_event           (5'd0),
      .filterbank_ctrl_config_count    (16'd0),
      .dma_ctrl_head                   (64'd0),
      .dma_ctrl_irq                    (2'd0),
      .dma_ctrl_published_event        (2'd0),
      .dma_ctrl_dropped_event          (2'd0),
      .dma_ctrl_axi_error_event        (1'b0),
      .dma_ctrl_axi_halted             (1'b0),
      .chain_busy                      (1'b0)
  );

  // The request's valid bit leads the table request
  localparam CONTROLS = 7;
  wire [CONTROLS-1:0] control = {
    irq, apb_pready, apb_pslverr, ingress_start, ingress_stop, commit_armed, table_request[55]
  };
  wire [CONTROLS*NAME_CHARS*8-1:0] control_names = {
    "irq                     ",
    "apb_pready              ",
    "apb_pslverr             ",
    "ingress_start           ",
    "ingress_stop            ",
    "commit_armed            ",
    "table_valid             "
  };
`elsif KFS_XCHECK_DMA
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [1:0] irq;
  wire [1:0] published;
  wire [1:0] dropped;
  wire axi_error;
  wire axi_halted;

  kfs_dma dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ring                    ('0),
      .integrator_dma_ctrl     ('0),
      .integrator_dma_data     ('0),
      .integrator_dma_header   ('0),
      .filterbank_dma_ctrl     ('0),
      .filterbank_dma_data     ('0),
      .filterbank_dma_header   ('0),
      .dma_ctrl_head           (),
      .dma_ctrl_irq            (irq),
      .dma_ctrl_published_event(published),
      .dma_ctrl_dropped_event  (dropped),
      .dma_ctrl_axi_error_event(axi_error),
      .dma_ctrl_axi_halted     (axi_halted),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (1'b0),
      .m_axi_awid              (),
      .m_axi_awaddr            (),
      .m_axi_awlen             (),
      .m_axi_awsize            (),
      .m_axi_awburst           (),
      .m_axi_awlock            (),
      .m_axi_awcache           (),
      .m_axi_awprot            (),
      .m_axi_awqos             (),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (1'b0),
      .m_axi_wdata             (),
      .m_axi_wstrb             (),
      .m_axi_wlast             (),
      .m_axi_bvalid            (1'b0),
      .m_axi_bready            (m_axi_bready),
      .m_axi_bid               ('0),
      .m_axi_bresp             (2'd0)
  );

  localparam CONTROLS = 11;
  wire [CONTROLS-1:0] control = {
    m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq, published, dropped, axi_error, axi_halted
  };
  wire [CONTROLS*NAME_CHARS*8-1:0] control_names = {
    "m_axi_awvalid           ",
    "m_axi_wvalid            ",
    "m_axi_bready            ",
    "dma_ctrl_irq[1]         ",
    "dma_ctrl_irq[0]         ",
    "published_event[1]      ",
    "published_event[0]      ",
    "dropped_event[1]        ",
    "dropped_event[0]        ",
    "axi_error_event         ",
    "axi_halted              "
  };
`elsif KFS_XCHECK_INGRESS
  wire noise_diode;
  wire running;
  wire commit_taken;
  wire spectrum_event;
  wire zero_filled_event;
  wire [4:0] overrange_event;
  wire pattern_error_event;
  wire [33:0] table_response;
  wire [`KFS_FRAME_W-1:0] frame;

  kfs_ingress dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .adc_x_data                      (64'd0),
      .adc_x_valid                     (1'b0),
      .adc_y_data                      (64'd0),
      .adc_y_valid                     (1'b0),
      .cfg                             ('0),
      .live                            ('0),
      .ctrl_ingress_start              (1'b0),
      .ctrl_ingress_stop               (1'b0),
      .ctrl_ingress_commit_armed       (1'b0),
      .ctrl_ingress_commit_spectrum    (48'd0),
      .ctrl_ingress_pps_count          (32'd0),
      .ctrl_ingress_sample_offset      (32'd0),
      .ingress_ctrl_running            (running),
      .ingress_ctrl_spectrum           (),
      .ingress_ctrl_commit_taken       (commit_taken),
      .ingress_ctrl_config_count       (),
      .ingress_ctrl_spectrum_event     (spectrum_event),
      .ingress_ctrl_zero_filled_event  (zero_filled_event),
      .ingress_ctrl_overrange_event    (overrange_event),
      .ingress_ctrl_pattern_error_event(pattern_error_event),
      .table_req                       ('0),
      .table_rsp                       (table_response),
      .noise_diode                     (noise_diode),
      .ingress_pfb_frame               (frame),
      .ingress_pfb_x                   (),
      .ingress_pfb_y                   ()
  );

  // The response's done bit and the frame's valid bit lead their structs
  localparam CONTROLS = 13;
  wire [CONTROLS-1:0] control = {
    noise_diode,
    running,
    commit_taken,
    spectrum_event,
    zero_filled_event,
    overrange_event,
    pattern_error_event,
    table_response[33],
    frame[`KFS_FRAME_W-1]
  };
  wire [CONTROLS*NAME_CHARS*8-1:0] control_names = {
    "noise_diode             ",
    "ingress_ctrl_running    ",
    "commit_taken            ",
    "spectrum_event          ",
    "zero_filled_event       ",
    "overrange_event[4]      ",
    "overrange_event[3]      ",
    "overrange_event[2]      ",
    "overrange_event[1]      ",
    "overrange_event[0]      ",
    "pattern_error_event     ",
    "table_done              ",
    "ingress_pfb_frame.valid "
  };
`elsif KFS_XCHECK_PIECE
  // Ports, instance and the outputs to read, written by syn/netlist_xcheck
  `include "piece.vh"
`endif

  // RESET AND CHECK
  // Reset is held for eight cycles and the outputs are checked for 64 cycles
  // from the fourth cycle after it ends, which covers the reset synchronizer.
  integer i;

  initial begin
    unknown_cycles = 0;
    for (cycle = 0; cycle < 8; cycle = cycle + 1) begin
      @(posedge clk);
    end
    #0.5 rst_n = 1'b1;
    for (cycle = 0; cycle < 68; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= 4) begin
        for (i = 0; i < CONTROLS; i = i + 1) begin
          if (control[i] !== 1'b0 && control[i] !== 1'b1) begin
            unknown_cycles = unknown_cycles + 1;
            $display("UNKNOWN %0s in cycle %0d after reset",
                     control_names[i*NAME_CHARS*8+:NAME_CHARS*8], cycle);
          end
        end
      end
    end
    if (unknown_cycles == 0) begin
      $display("PASS %0d control outputs known after reset", CONTROLS);
    end else begin
      $display("FAIL %0d unknown output samples", unknown_cycles);
    end
    $finish;
  end

endmodule
