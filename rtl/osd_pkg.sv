// =============================================================================
// osd_pkg.sv : build configuration, widths and shared types
// =============================================================================

// Not every build uses every constant, for example the latency figures
// are read by testbenches and assertions only.
/* verilator lint_off UNUSEDPARAM */
package osd_pkg;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int unsigned nsc;          // subcarriers, one lane each (1 to 4)
    int unsigned p;            // symbols per beat (2, 4, 8)
    int unsigned ntaps;        // T/2 taps per butterfly filter (7 to 21, odd)
    int unsigned slot_cycles;  // engine cycles per slot (1 to 16)
    int unsigned lead;         // slots between owner decision and slot start
  } osd_cfg_t;

  localparam osd_cfg_t OSD_CFG_DEFAULT = '{
      nsc: 4,
      p: 8,
      ntaps: 11,
      slot_cycles: 16,
      lead: 4
  };

  // ---------------------------------------------------------------------------
  // Limits and widths
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_NSC      = 4;
  localparam int unsigned CTX_W        = 2;
  localparam int unsigned MAX_P        = 8;
  localparam int unsigned MAX_NTAPS    = 21;

  localparam int unsigned IN_W         = 9;    // channelizer I and Q
  localparam int unsigned SMP_W        = 10;   // osd_tr output I and Q
  localparam int unsigned SYM_W        = 12;   // equalized symbol I and Q
  localparam int unsigned TAP_W        = 12;   // MIMO tap I and Q
  localparam int unsigned TAP_FRAC     = 8;    // MIMO tap fraction bits
  localparam int unsigned MTAP_W       = 24;   // master tap I and Q
  localparam int unsigned MTAP_FRAC    = 20;   // master tap fraction bits
  localparam int unsigned LLR_W        = 6;
  localparam int unsigned GAIN_W       = 16;   // demapper output gain, Q2.14
  localparam int unsigned GAIN_BOUND_W = 11;   // 16QAM boundary 2gD
  localparam int unsigned GAIN_TERM_W  = 15;   // gain term of one symbol
  localparam int unsigned GAIN_BEAT_TERM_W   = 20;
  localparam int unsigned GAIN_BEAT_WEIGHT_W = 9;
  localparam int unsigned NCO_W        = 32;   // NCO phase and frequency words
  localparam int unsigned PHASE_W      = 16;   // carrier phase, fraction of a turn
  localparam int unsigned CENT_W       = 12;   // tap centroid, Q5.6 taps off centre
  localparam int unsigned ENERGY_W     = 24;   // engine error energy report
  localparam int unsigned SNR_W        = 16;   // SNR in dB, Q8.8 signed
  localparam int unsigned DC_W         = 18;   // sum of the 12-bit taps of a filter
  localparam int unsigned CNT_W        = 16;   // saturating event counters
  localparam int unsigned APB_ADDR_W   = 12;
  localparam int unsigned APB_DATA_W   = 32;

  // Constellation grid: 16QAM levels are +-D and +-3D, QPSK, header and
  // pilot symbols sit on the corners (+-3D, +-3D).
  localparam int unsigned CONST_D      = 128;

  // ---------------------------------------------------------------------------
  // Frame format
  // ---------------------------------------------------------------------------
  localparam int unsigned SF_SYMBOLS    = 8192;
  localparam int unsigned HDR_SYMBOLS   = 64;
  localparam int unsigned HDR_COUNT_W   = 7;   // header matches of one polarization, 0 to 64
  localparam int unsigned PILOT_SPACING = 32;
  localparam int unsigned NUM_PILOTS    = (SF_SYMBOLS - HDR_SYMBOLS) / PILOT_SPACING;
  localparam int unsigned BEAT_IDX_W    = 12;  // beats per superframe up to 4096
  localparam int unsigned NCO_EPOCH_W   = 3;

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  localparam int unsigned ROUND_SLOTS  = 16;
  localparam int unsigned SLOT_W       = 4;
  localparam int unsigned CAP_W        = 5;    // spare slots per round, 0 to 16
  localparam int unsigned CPR_WIN_MAX  = 32;

  // ---------------------------------------------------------------------------
  // Lane latencies in cycles, beat-independent part
  // ---------------------------------------------------------------------------
  // osd_tr: accepted input beat to output beat, when the elastic buffer
  // already holds the samples for it
  localparam int unsigned TR_LAT       = 12;
  // osd_mimo: input beat to equalized beat
  localparam int unsigned MIMO_LAT     = 8;
  // osd_cpr: completing beat to output beat, after the window lookahead
  localparam int unsigned CPR_LAT      = 24;
  // osd_demap: input beat to LLR beat
  localparam int unsigned DEMAP_LAT    = 8;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LOCK_OFF     = 3'd0,
    LOCK_CMA     = 3'd1,
    LOCK_FOE     = 3'd2,
    LOCK_SYNC    = 3'd3,
    LOCK_TRACK   = 3'd4,
    LOCK_BACKOFF = 3'd5
  } osd_lock_e;

  typedef enum logic [1:0] {
    MODE_IDLE = 2'd0,
    MODE_CMA  = 2'd1,
    MODE_RDE  = 2'd2,
    MODE_DD   = 2'd3
  } osd_mode_e;

  // ---------------------------------------------------------------------------
  // Complex samples and taps, I in the upper half
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [IN_W-1:0] re;
    logic signed [IN_W-1:0] im;
  } osd_in_smp_t;

  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } osd_smp_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } osd_sym_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } osd_tap_t;

  typedef struct packed {
    logic signed [MTAP_W-1:0] re;
    logic signed [MTAP_W-1:0] im;
  } osd_mtap_t;

  // ---------------------------------------------------------------------------
  // Beat tag, carried by every lane beat from osd_tr on
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BEAT_IDX_W-1:0]  beat_idx;   // beat index within the superframe
    logic                   sof;        // first beat of a superframe
    logic                   cfg_epoch;  // toggles at every shadow copy
    logic [NCO_EPOCH_W-1:0] nco_epoch;  // counts acquisition word writes
    logic                   framed;     // frame lock held when the beat left osd_tr
    logic                   track;      // context in TRACK when the beat left osd_tr
    logic                   bank;       // MIMO tap bank, set by osd_mimo
  } osd_tag_t;

  // ---------------------------------------------------------------------------
  // Per-context control set, active copy of the shadow registers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        enable;
    logic        mod16;            // 0 QPSK, 1 16QAM
    logic [4:0]  step_cma;         // engine step 2^-step per mode
    logic [4:0]  step_rde;
    logic [4:0]  step_dd;
    logic [4:0]  tr_kp;            // timing loop gains 2^-k, tracking
    logic [4:0]  tr_ki;
    logic [4:0]  tr_kp_acq;        // timing loop gains 2^-k, acquisition
    logic [4:0]  tr_ki_acq;
    logic [4:0]  cent_kp;          // centroid gains 2^-k, proportional
    logic [4:0]  cent_ki;          // and integral
    logic [5:0]  cpr_window;       // phase window W in symbols, 1 to 32
    logic [4:0]  trk_step;         // polarization tracker step 2^-k
    logic [4:0]  ft_gain;          // frequency tracking gain 2^-k
    logic [7:0]  llr_scale_qpsk;   // LLR scale for QPSK beats, Q3.5
    logic [7:0]  llr_scale_16qam;  // LLR scale for 16QAM beats, Q3.5
    logic [15:0] snr_thresh;       // dB, Q8.8 signed
    logic [7:0]  hdr_thresh;       // header matches per superframe, of 128
    logic [3:0]  miss_limit;       // consecutive misses for loss of lock
    logic [15:0] cma_thresh;       // CMA error energy for settling
    logic [11:0] cma_updates;      // updates below threshold to leave CMA
    logic [11:0] rde_updates;      // RDE updates in SYNC (16QAM)
    logic [11:0] dd_updates;       // DD updates before TRACK
    logic [3:0]  slip_pilots;      // agreeing pilots for a slip correction
    logic [HDR_COUNT_W-1:0] sync_thresh;  // header symbols to match, of 64
    logic [4:0]  step_cma_16qam;   // 16QAM engine and tracker steps 2^-k
    logic [4:0]  step_dd_16qam;
    logic [4:0]  trk_step_16qam;
    logic [5:0]  ted_window;       // timing detector window, units of 8 symbols
    logic [4:0]  ted_det_shift;    // window dropped below 2^-k of the energy squared
    logic [4:0]  rot_step;         // input rotator step 2^-k
    logic [4:0]  rot_leak;         // input rotator leak toward identity 2^-k
  } osd_ctx_cfg_t;

  // ---------------------------------------------------------------------------
  // Global control set
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   reserved;
    logic [CTX_W-1:0]       ctx;
  } osd_slot_entry_t;

  typedef struct packed {
    osd_slot_entry_t [ROUND_SLOTS-1:0] slot_table;
    logic [MAX_NSC-1:0][CAP_W-1:0]     cap;
    logic [7:0]                        backoff_base;    // rounds
    logic [3:0]                        backoff_limit;   // largest exponent
    logic [15:0]                       acq_window;      // rounds
    logic [15:0]                       watchdog_limit;  // cycles without a beat
    logic [15:0]                       foe_limit;       // cycles per estimator service
    logic [15:0]                       foe_thresh;      // peak to mean threshold
    logic [15:0]                       sing_thresh;     // singularity ratio, Q0.16
  } osd_glb_cfg_t;

  // Acquisition window reset, the rounds that span the symbols of 64 rounds
  // of the default build
  localparam int unsigned ACQ_SPAN_SYMBOLS = 131072;

  function automatic logic [15:0] acq_window_reset(input int unsigned slot_cycles,
                                                   input int unsigned p);
    int unsigned round_symbols;
    round_symbols = ROUND_SLOTS * slot_cycles * p;
    return 16'((ACQ_SPAN_SYMBOLS + round_symbols - 1) / round_symbols);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-context control from osd_ctx to every unit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    osd_lock_e   state;       // lock state
    osd_mode_e   mode;        // engine error mode
    logic        clear;          // context reset, one cycle
    logic        clear_pending;  // clear requested and not yet issued
    logic        cma_entry;      // entry to CMA, one cycle
    logic        parity_flip;    // CMA restart on the other sample parity, one cycle
    logic        snr_win_start;  // start a short SNR window, one cycle
    logic        search_hold;    // header search held until a retry word lands
    logic        lol;            // loss of lock counted in this cycle, decoded
  } osd_ctx_ctl_t;

  // ---------------------------------------------------------------------------
  // Scheduler to engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             slot_start;   // first cycle of a slot
    logic [SLOT_W-1:0] slot_idx;    // slot starting, valid with slot_start
    logic             next_valid;   // owner decided for slot slot_idx + lead
    logic [CTX_W-1:0] next_ctx;
    logic             now_valid;    // owner of the slot starting, after recheck
    logic [CTX_W-1:0] now_ctx;
  } osd_sched_t;

  // ---------------------------------------------------------------------------
  // Tap commands from osd_ctx, executed at the start of the context's slot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             init;         // centre spike on XX and YY
    logic             orth;         // Y row from X row
    logic             apply_freq;   // rotate taps and write NCO word
    logic [NCO_W-1:0] freq;         // absolute acquisition word
    logic [1:0]       shift_row;    // row X (bit 0) or Y (bit 1) one symbol early
  } osd_cmd_t;

  // ---------------------------------------------------------------------------
  // Engine reports, one per context
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [DC_W-1:0] re;
    logic signed [DC_W-1:0] im;
  } osd_dc_t;

  typedef struct packed {
    osd_dc_t [3:0]       dc;           // tap sums of filters xx, xy, yx, yy
    logic                slot_done;    // post-slot report valid, one cycle
    logic [ENERGY_W-1:0] err_energy;   // running error energy
    logic [7:0]          updates;      // updates made in the slot
    logic [1:0]          spread;       // row X (bit 0) or Y (bit 1) spread over taps
    logic                cmd_done;     // a command was executed, one cycle
    logic                freq_done;    // apply-frequency executed, one cycle
  } osd_upd_rpt_t;

  // ---------------------------------------------------------------------------
  // Engine to osd_tr
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             nco_wr;       // write the acquisition word
    logic [NCO_W-1:0] nco_word;
    logic             cent_valid;   // centroid report
    logic signed [CENT_W-1:0] centroid;
  } osd_tr_ctl_t;

  // ---------------------------------------------------------------------------
  // Frame sync from osd_acq to the lane
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;     // one cycle
    logic [BEAT_IDX_W-1:0] beat_idx;  // tag of the beat that holds the header start
    logic [2:0]            offset;    // header start symbol within that beat
    logic                  swap;      // MIMO output Y carries the X leaf signal
    logic [1:0]            quad_x;    // quadrant offset, multiples of pi/2
    logic [1:0]            quad_y;
  } osd_sync_t;

  // ---------------------------------------------------------------------------
  // Frequency estimate from osd_acq
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             valid;    // one cycle, service ended
    logic [CTX_W-1:0] ctx;
    logic             ok;       // peak above threshold within the limit
    logic             at_edge;  // peak within one bin of Nyquist
    logic [NCO_W-1:0] freq;     // absolute NCO word
  } osd_foe_rsp_t;

  // ---------------------------------------------------------------------------
  // Lane events to osd_ctx and osd_regs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    sf_boundary;  // osd_tr emits a superframe's first beat
    logic                    buf_error;    // elastic buffer over or underflow
    logic                    wd_expired;   // input watchdog expired, level
    logic                    sf_closed;    // osd_demap ended a superframe
    logic                    llr_open;     // a superframe is being sent, level
    logic                    hdr_miss;     // with sf_closed
    logic                    snr_low;      // with sf_closed
    logic                    snr_win_done; // short SNR window ended, one cycle
    logic                    snr_win_pass;
    logic                    slip;         // pilot slip correction, one cycle
    logic                    slip_repaired; // with slip, symbols turned back
    logic signed [SNR_W-1:0] snr;          // last superframe SNR, dB Q8.8
  } osd_lane_evt_t;

  // ---------------------------------------------------------------------------
  // Per-context counters kept by osd_ctx
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CNT_W-1:0] lock_count;   // entries to TRACK
    logic [CNT_W-1:0] lol_count;    // losses of lock
    logic [CNT_W-1:0] attempts;     // entries to CMA
    logic [CNT_W-1:0] failures;     // entries to BACKOFF
  } osd_ctx_cnt_t;

  // ---------------------------------------------------------------------------
  // Per-context status to osd_regs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    osd_lock_e               state;
    logic                    framed;
    logic [NCO_W-1:0]        nco_word;    // total NCO frequency word
    logic [NCO_W-1:0]        foe_word;    // last frequency estimate
    logic signed [SNR_W-1:0] snr;         // last superframe
    logic [CNT_W-1:0]        slip_count;
    osd_ctx_cnt_t            cnt;
    logic                    lol;         // loss of lock counted, one cycle
  } osd_ctx_sts_t;

  // ---------------------------------------------------------------------------
  // Status record, one status-stream beat per superframe
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [GAIN_W-1:0]       gain;         // output gain, Q2.14
    logic [CNT_W-1:0]        lol_count;    // saturating
    logic [CNT_W-1:0]        lock_count;   // saturating
    logic [7:0]              err_flags;    // {slips_repaired[4:0], llr_sat, wd_expired, buf_error}
    logic [7:0]              slips;        // slip corrections in the superframe
    logic [CNT_W-1:0]        slip_count;   // saturating
    logic signed [SNR_W-1:0] snr;          // payload SNR, dB Q8.8
    logic [7:0]              hdr_matches;  // header symbols matched, of 128
    logic                    reserved_lo;
    logic                    mod16;
    logic                    hdr_miss;
    logic                    cut;          // superframe closed early
    logic                    framed;
    osd_lock_e               state;
    logic [15:0]             sf_count;     // superframes since the context left OFF
  } osd_status_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
