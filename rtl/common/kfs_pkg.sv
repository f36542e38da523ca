// Shared widths, stream beats, configuration and record formats.
package kfs_pkg;

  // SIZES
  localparam int unsigned LOG2_POINTS_MIN = 10;
  localparam int unsigned LOG2_POINTS_MAX = 17;
  localparam int unsigned LOG2_POINTS_DEFAULT = 17;
  localparam int unsigned LANES = 8;  // samples per polarization per cycle
  localparam int unsigned LOG2_LANES = 3;
  localparam int unsigned CHANNELS_PER_CYCLE = 4;  // per polarization after separation
  localparam int unsigned CHANNEL_BLOCKS = 16;
  localparam int unsigned LOG2_CHANNEL_BLOCKS = 4;
  localparam int unsigned RAM_READ_LATENCY = 3;  // cycles from a wrapper read to its data

  // log2 of cycles per frame, channels per polarization and cycles per channel block
  function automatic int unsigned log2_frame_cycles(int unsigned log2_points);
    return log2_points - LOG2_LANES;
  endfunction

  function automatic int unsigned log2_channels(int unsigned log2_points);
    return log2_points - 1;
  endfunction

  function automatic int unsigned log2_block_cycles(int unsigned log2_points);
    return log2_points - 1 - 2 - LOG2_CHANNEL_BLOCKS;
  endfunction

  // WIDTHS
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned DATA_W = 18;  // complex component from PFB to separation
  localparam int unsigned COEF_W = 18;
  localparam int unsigned TWIDDLE_W = 16;
  localparam int unsigned STOKES_W = 16;
  localparam int unsigned STOKES_I_W = STOKES_W + 1;
  localparam int unsigned SK_SUM_W = 24;
  localparam int unsigned SK_S2_W = 28;
  localparam int unsigned INTEG_SUM_W = 32;
  localparam int unsigned FLAG_COUNT_W = 16;
  localparam int unsigned SPECTRUM_W = 48;
  localparam int unsigned PPS_COUNT_W = 32;
  localparam int unsigned SAMPLE_OFFSET_W = 32;
  localparam int unsigned CONFIG_COUNT_W = 16;
  localparam int unsigned FFT_STAGES_MAX = LOG2_POINTS_MAX;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_BURST_MAX = 16;
  localparam int unsigned AXI_OUTSTANDING_MAX = 32;
  localparam int unsigned RECORD_LENGTH_W = 24;  // bytes, header included
  localparam int unsigned RINGS = 2;
  localparam int unsigned RING_INTEGRATOR = 0;
  localparam int unsigned RING_FILTERBANK = 1;

  // SAMPLE AND DATA TYPES
  typedef logic signed [SAMPLE_W-1:0] kfs_sample_t;
  typedef kfs_sample_t [LANES-1:0] kfs_sample_lanes_t;  // sample 0 in bits [7:0]

  typedef struct packed {
    logic signed [DATA_W-1:0] re;
    logic signed [DATA_W-1:0] im;
  } kfs_complex_t;

  typedef kfs_complex_t [LANES-1:0] kfs_complex_lanes_t;
  typedef kfs_complex_t [CHANNELS_PER_CYCLE-1:0] kfs_channels_t;

  typedef struct packed {
    logic [STOKES_W-1:0]        xx;
    logic [STOKES_W-1:0]        yy;
    logic signed [STOKES_W-1:0] xy_re;
    logic signed [STOKES_W-1:0] xy_im;
  } kfs_stokes_t;

  typedef kfs_stokes_t [CHANNELS_PER_CYCLE-1:0] kfs_stokes_channels_t;

  // SPECTRUM TAG AND FRAME STREAM
  typedef struct packed {
    logic [SPECTRUM_W-1:0]      spectrum;
    logic [PPS_COUNT_W-1:0]     pps_count;      // accepted PPS edges since start of time base
    logic [SAMPLE_OFFSET_W-1:0] sample_offset;  // samples since that edge
    logic [CONFIG_COUNT_W-1:0]  config_count;   // parameter set the spectrum is made under
    logic                       diode_on;
  } kfs_tag_t;

  typedef struct packed {
    logic        zero_filled;
    logic        diode_transition;
    logic        fft_overflow;
    logic [15:0] saturation_count;  // Stokes saturations, saturating count
  } kfs_status_t;

  // Tag is meaningful on frame_start beats, status on frame_end beats.
  typedef struct packed {
    logic        valid;
    logic        frame_start;
    logic        frame_end;
    kfs_tag_t    tag;
    kfs_status_t status;
  } kfs_frame_t;

  // SK TO FILTERBANK
  typedef struct packed {
    logic [CHANNELS_PER_CYCLE-1:0]                 masked;
    logic [CHANNELS_PER_CYCLE-1:0][STOKES_I_W-1:0] stokes_i;
  } kfs_power_channels_t;

  // SK TO INTEGRATOR
  localparam int unsigned SK_M_W = 9;  // M, 16 to 256
  localparam int unsigned INTEG_LENGTH_W = 17;  // L, 64 to 65,536
  localparam int unsigned SK_COUNT_W = 9;  // spectra of one SK block

  typedef struct packed {
    logic                       flagged;       // kurtosis out of range, block not blanked
    logic                       s2_saturated;  // S2 at full scale, block not blanked
    logic [SK_SUM_W-1:0]        xx;
    logic [SK_SUM_W-1:0]        yy;
    logic signed [SK_SUM_W-1:0] xy_re;
    logic signed [SK_SUM_W-1:0] xy_im;
  } kfs_release_channel_t;

  // Counts over the M spectra of one SK block
  typedef struct packed {
    logic [SK_COUNT_W-1:0] diode_on_spectra;
    logic [SK_COUNT_W-1:0] overflow_spectra;
    logic [23:0]           saturation_count;
    logic                  zero_filled;
    logic                  diode_transition;
    logic                  fft_overflow;
    logic                  saturation;
  } kfs_release_stats_t;

  // One beat of a release pass. Pass fields are constant over the pass.
  typedef struct packed {
    logic                                          valid;
    logic                                          pass_start;
    logic                                          pass_end;
    logic [LOG2_CHANNEL_BLOCKS-1:0]                block;
    logic                                          integ_first;   // block opens an integration
    logic                                          fresh;         // first integration after restart
    logic                                          blanked;
    logic                                          restart;       // pulse, no beat on that cycle
    logic                                          stop;          // pulse, no beat on that cycle
    logic [SK_M_W-1:0]                             sk_m;
    logic [INTEG_LENGTH_W-1:0]                     integ_length;
    kfs_tag_t                                      first_tag;     // first spectrum of the SK block
    kfs_release_stats_t                            stats;
    kfs_release_channel_t [CHANNELS_PER_CYCLE-1:0] channel;
  } kfs_release_t;

  // Parameter set loaded by the SK unit at a restart
  typedef struct packed {
    logic [CONFIG_COUNT_W-1:0] config_count;
    logic [SK_M_W-1:0]         sk_m;
    logic [4:0]                s2_shift;
    logic [15:0]               t_lo;
    logic [15:0]               t_hi;
    logic [INTEG_LENGTH_W-1:0] integ_length;
  } kfs_sk_params_t;

  // Per-beat control from the block schedule
  typedef struct packed {
    logic                           valid;         // beat of a running frame
    logic                           frame_start;
    logic                           frame_end;
    logic                           beat_odd;
    logic                           pass_start;
    logic                           pass_end;
    logic [LOG2_CHANNEL_BLOCKS-1:0] block;
    logic                           active;        // block past its lead-in
    logic                           sk_first;      // first spectrum of an SK block
    logic                           release_pass;  // release of the previous SK block
    logic                           blanked;
    logic                           mask_valid;
    logic                           restart;
    logic                           stop;
  } kfs_sk_ctrl_t;

  // Block sub-sums of one channel in the SK RAM word
  typedef struct packed {
    logic [SK_SUM_W-1:0]        xx;
    logic [SK_SUM_W-1:0]        yy;
    logic signed [SK_SUM_W-1:0] xy_re;
    logic signed [SK_SUM_W-1:0] xy_im;
  } kfs_sk_sums_t;

  typedef struct packed {
    kfs_sk_sums_t       sums;
    logic [SK_S2_W-1:0] s2_x;
    logic [SK_S2_W-1:0] s2_y;
  } kfs_sk_word_t;  // 152 bits, the mask bit sits in its own RAM

  // Release pass description, queued from the schedule to the output
  typedef struct packed {
    logic                      integ_first;
    logic                      fresh;
    logic                      blanked;
    logic [SK_M_W-1:0]         sk_m;
    logic [INTEG_LENGTH_W-1:0] integ_length;
    kfs_tag_t                  first_tag;
    kfs_release_stats_t        stats;
  } kfs_sk_pass_t;

  // END SK TO INTEGRATOR

  // RECORD STREAMS TO THE DMA
  // A record is record_start .. record_end on valid beats. abort may be
  // asserted on any cycle while a record is open, and ends it. A record_start
  // beat with abort and no record open is a record refused and counted at
  // once. The header is sampled on the record_end beat. length is sampled on
  // the record_start beat.
  typedef struct packed {
    logic                       valid;
    logic                       record_start;
    logic                       record_end;
    // abort is reserved only in languages other than SystemVerilog
    /* verilator lint_off SYMRSVDWORD */
    logic                       abort;
    /* verilator lint_on SYMRSVDWORD */
    logic [RECORD_LENGTH_W-1:0] length;
  } kfs_record_ctrl_t;

  localparam int unsigned DUMP_CHANNEL_W = 4 * INTEG_SUM_W + FLAG_COUNT_W;  // 144
  localparam int unsigned DUMP_W = CHANNELS_PER_CYCLE * DUMP_CHANNEL_W;  // 576

  // One channel of an integrator record, memory order from the LSB
  typedef struct packed {
    logic [FLAG_COUNT_W-1:0]       flag_count;
    logic signed [INTEG_SUM_W-1:0] xy_im;
    logic signed [INTEG_SUM_W-1:0] xy_re;
    logic [INTEG_SUM_W-1:0]        yy;
    logic [INTEG_SUM_W-1:0]        xx;
  } kfs_dump_channel_t;

  typedef kfs_dump_channel_t [CHANNELS_PER_CYCLE-1:0] kfs_dump_data_t;

  // RECORD HEADER
  // 128 bytes reserved at the start of every record and written last. Word 0
  // is bits [31:0]. Fields marked DMA are filled by the DMA, the rest by the
  // unit that makes the record.
  localparam int unsigned HEADER_BYTES = 128;
  localparam int unsigned HEADER_W = HEADER_BYTES * 8;
  localparam logic [15:0] HEADER_MAGIC = 16'h4B46;
  localparam logic [7:0] HEADER_VERSION = 8'd1;
  localparam logic [7:0] RECORD_TYPE_INTEGRATOR = 8'd0;
  localparam logic [7:0] RECORD_TYPE_FILTERBANK = 8'd1;

  typedef struct packed {
    logic [14:0] blanked_blocks;    // SK blocks blanked in this channel block
    logic [16:0] diode_on_spectra;  // unblanked diode-on spectra integrated
  } kfs_block_word_t;

  typedef struct packed {
    logic [9:0] reserved;
    logic       restart;           // first record after a start or commit
    logic       saturation;        // any Stokes saturation
    logic       fft_overflow;      // any FFT stage overflow
    logic       diode_transition;  // any spectrum in a diode transition
    logic       zero_filled;       // any zero-filled spectrum
    logic       diode_on;          // diode state at the first spectrum
  } kfs_header_flags_t;

  typedef struct packed {
    kfs_block_word_t [CHANNEL_BLOCKS-1:0] block_word;         // words 16 to 31, block 0 in word 16
    logic [31:0]                          reserved_15;
    logic [31:0]                          reserved_14;
    logic [31:0]                          masked_channels;    // filterbank
    logic [31:0]                          spectra;            // spectra per record (L or S)
    logic [31:0]                          blanked_blocks;     // sum over channel blocks
    logic [31:0]                          flagged_blocks;     // channel SK blocks flagged
    logic [31:0]                          saturation_count;
    logic [31:0]                          overflow_spectra;
    logic [31:0]                          drop_count;         // DMA
    logic [15:0]                          format;             // word 6 upper half
    logic [CONFIG_COUNT_W-1:0]            config_count;       // word 6 lower half
    logic [SAMPLE_OFFSET_W-1:0]           sample_offset;
    logic [PPS_COUNT_W-1:0]               pps_count;
    kfs_header_flags_t                    flags;              // word 3 upper half
    logic [15:0]                          first_spectrum_hi;
    logic [31:0]                          first_spectrum_lo;
    logic [31:0]                          length;             // DMA, bytes with header
    logic [15:0]                          magic;              // DMA
    logic [7:0]                           version;            // DMA
    logic [7:0]                           record_type;        // DMA
  } kfs_header_t;

  // CONFIGURATION
  // Parameter set committed from the shadow registers. Every pipeline point
  // loads the fields it uses on the first frame_start beat whose
  // tag.config_count differs from the count it last loaded.
  typedef struct packed {
    logic [FFT_STAGES_MAX-1:0] fft_shift;               // bit s shifts stage s, stage 0 first
    logic [4:0]                stokes_shift;
    logic [8:0]                sk_m;                    // 16 to 256
    logic [4:0]                sk_s2_shift;
    logic [15:0]               sk_t_lo;
    logic [15:0]               sk_t_hi;
    logic [16:0]               integ_length;            // L, 64 to 65,536
    logic                      fb_enable;
    logic [2:0]                fb_channel_log2;         // C = 2^n, 0 to 6
    logic [8:0]                fb_time_sum;             // S, 1 to 256
    logic [1:0]                fb_bits;                 // 0: 8 bits, 1: 4 bits, 2: 2 bits
    logic [4:0]                fb_shift;
    logic                      diode_enable;
    logic [15:0]               diode_period;            // spectra
    logic [15:0]               diode_on;                // spectra on per period
    logic [7:0]                diode_settle;            // spectra blanked after the window
    logic                      source_enable;           // test source replaces the ADC
    logic [31:0]               source_tone_step;        // phase step per sample, 2^32 per turn
    logic [7:0]                source_tone_amplitude;
    logic [7:0]                source_noise_amplitude;
    logic                      search_enable;
    logic [3:0]                search_widths;           // W, boxcars of 1 to 2^(W-1) samples
    logic [3:0]                search_shift;            // a, baseline and spread averages
    logic [4:0]                search_groups;           // N_DM / 16
    logic [7:0]                search_hold;             // H_c, time samples
    logic [23:0]               search_k0;               // scale of trial 0
    logic [15:0]               search_dk;               // scale step between trials
    logic [15:0]               search_threshold;        // T, 8 fraction bits
  } kfs_cfg_t;

  // Settings that act at once, outside the commit
  typedef struct packed {
    logic        align_check_enable;
    logic [7:0]  overrange_level;     // |sample| at or above counts as overrange
    logic        histogram_start;     // pulse
    logic [31:0] histogram_cycles;
  } kfs_ingress_live_t;

  typedef struct packed {
    logic                   enable;
    logic [AXI_ADDR_W-1:12] base;         // 4 KB aligned
    logic [31:12]           size;         // bytes, multiple of 4 KB
    logic [31:0]            tail;         // byte offset written by the host
    logic [15:0]            irq_count;
    logic [31:0]            irq_timeout;  // cycles, 0 disables
  } kfs_ring_cfg_t;

  // TABLE ACCESS FROM APB
  localparam int unsigned TABLE_INDEX_W = 20;
  typedef enum logic [1:0] {
    TABLE_PFB_COEF     = 2'd0,
    TABLE_FB_GAIN      = 2'd1,
    TABLE_HISTOGRAM    = 2'd2,
    TABLE_SEARCH_CURVE = 2'd3
  } kfs_table_id_e;

  // One request per access, held until done. done is a one-cycle pulse that
  // returns the tag of the request it answers, so control can ignore an
  // answer that comes after its access has timed out.
  localparam int unsigned TABLE_TAG_W = 4;

  typedef struct packed {
    logic                     valid;
    logic                     write;
    kfs_table_id_e            table_id;
    logic [TABLE_TAG_W-1:0]   tag;
    logic [TABLE_INDEX_W-1:0] index;
    logic [APB_DATA_W-1:0]    wdata;
  } kfs_table_req_t;

  typedef struct packed {
    logic                   done;
    logic                   error;
    logic [TABLE_TAG_W-1:0] tag;
    logic [APB_DATA_W-1:0]  rdata;
  } kfs_table_rsp_t;

  // TRANSIENT SEARCH
  localparam int unsigned SEARCH_VALUE_W = 8;  // filterbank value, b bits zero-extended
  localparam int unsigned SEARCH_GROUP_W = LOG2_POINTS_MAX - 3;  // four output channels a group
  localparam int unsigned SEARCH_TRIAL_W = 8;
  localparam int unsigned SEARCH_WIDTH_W = 3;
  localparam int unsigned SEARCH_SCORE_W = 32;
  localparam int unsigned SEARCH_SIGMA_W = 28;
  localparam int unsigned SEARCH_MERGED_W = 8;
  localparam int unsigned OVERLAY_ADDR_W = LOG2_POINTS_MAX - 4;  // accumulator word
  localparam int unsigned OVERLAY_DATA_W = 200;

  // Filterbank to search. A value beat carries four output channels. The
  // marks close, restart and run_end report an event at the filterbank input
  // in the cycle before, and the loaded settings change with restart.
  typedef struct packed {
    logic                                              valid;
    logic                                              record_start;
    logic                                              record_end;
    logic                                              record_abort;
    logic                                              close;           // a record's last frame_end
    logic                                              restart;
    logic                                              run_end;
    logic                                              enable;          // loaded fb_enable
    logic [2:0]                                        channel_log2;    // loaded c
    logic [7:0]                                        time_sum_m1;     // loaded S - 1
    logic [1:0]                                        bits;            // loaded output code
    logic [SEARCH_GROUP_W-1:0]                         group;
    logic [SPECTRUM_W-1:0]                             first_spectrum;  // valid with record_end
    logic [CHANNELS_PER_CYCLE-1:0][SEARCH_VALUE_W-1:0] value;
  } kfs_fb_value_t;

  // Search requests into the filterbank accumulator, served in free cycles
  typedef struct packed {
    logic                      valid;
    logic                      write;
    logic [OVERLAY_ADDR_W-1:0] address;
    logic [OVERLAY_DATA_W-1:0] wdata;
  } kfs_overlay_req_t;

  typedef struct packed {
    logic                      grant;        // the request of this cycle is served
    logic                      rdata_valid;  // data of a read granted RAM_READ_LATENCY cycles ago
    logic [OVERLAY_DATA_W-1:0] rdata;
  } kfs_overlay_rsp_t;

  // Candidate queue entry, word 0 in bits [31:0]
  typedef struct packed {
    logic                       reserved;
    logic [SEARCH_WIDTH_W-1:0]  width;     // boxcar of 2^width samples
    logic [SEARCH_SIGMA_W-1:0]  sigma;
    logic [SEARCH_SCORE_W-1:0]  score;
    logic [SEARCH_MERGED_W-1:0] merged;    // time samples merged, saturating
    logic [SEARCH_TRIAL_W-1:0]  trial;
    logic [SPECTRUM_W-1:0]      spectrum;  // boxcar's first sample
  } kfs_search_entry_t;

  // First failed admission check of a restart
  typedef enum logic [2:0] {
    SEARCH_ADMITTED           = 3'd0,
    SEARCH_REFUSED_FILTERBANK = 3'd1,
    SEARCH_REFUSED_CHANNELS   = 3'd2,
    SEARCH_REFUSED_CURVE      = 3'd3,
    SEARCH_REFUSED_DIODE      = 3'd4,
    SEARCH_REFUSED_DELAY      = 3'd5,
    SEARCH_REFUSED_FIT        = 3'd6,
    SEARCH_REFUSED_RATE       = 3'd7
  } kfs_search_reason_e;

endpackage
