// ADC lanes, PPS, noise diode, interrupt and reset pins of the block.
interface kfs_pins_if (
    input logic clk,
    input logic sample
);
  import kfs_pkg::*;

  logic              rst_n;
  logic              rst_sync_n;
  kfs_sample_lanes_t adc_x_data;
  logic              adc_x_valid;
  kfs_sample_lanes_t adc_y_data;
  logic              adc_y_valid;
  logic              pps;
  logic              noise_diode;
  logic              irq;
  longint            cycle;  // scenario cycle, 0 on the first cycle after the start-up wait
endinterface
