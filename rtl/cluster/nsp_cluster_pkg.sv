// Cluster unit types

package nsp_cluster_pkg;

  import nsp_pkg::*;

  // Table geometry
  localparam int unsigned Slots = 16;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned TableBanks = 4;
  localparam int unsigned BankW = 64;
  localparam int unsigned BankSelectW = $clog2(TableBanks);
  localparam int unsigned RecordW = TableBanks * BankW;
  localparam int unsigned TableDepth = MaxBeams * Slots;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam int unsigned ScrubAddrW = TableAddrW + BankSelectW;

  // Field widths
  localparam int unsigned WidthCodeW = 4;
  localparam int unsigned HitCountW = 16;
  localparam int unsigned LinkW = 16;
  localparam int unsigned LinkWidthW = 4;
  localparam int unsigned BeamsLog2W = 4;

  // Point of the search space in input-sample units
  typedef struct packed {
    logic [SweepW-1:0]      sweep;
    logic [SampleTimeW-1:0] sample_time;
    logic [WidthCodeW-1:0]  width;
  } point_t;

  // Open cluster; older[j] is set when this cluster was opened before the one in slot j
  typedef struct packed {
    logic                 valid;
    logic                 triggered;
    point_t               low;
    point_t               high;
    point_t               peak;
    logic [SnrW-1:0]      peak_snr;
    logic [LevelW-1:0]    peak_level;
    logic [HitCountW-1:0] hits;
    logic [Slots-1:0]     older;
  } cluster_t;

  // Most recent item of one level
  typedef struct packed {
    logic              seen;
    logic [GrainW-1:0] grain;
  } reach_t;

  // Stored words of one slot; slots 0 to 2 also carry the reach of levels 0 to 2
  localparam int unsigned RecordPadW = RecordW - $bits(reach_t) - $bits(cluster_t);

  typedef struct packed {
    logic [RecordPadW-1:0] pad;
    reach_t                reach;
    cluster_t              cluster;
  } record_t;

  // Configuration fields of the item's epoch
  typedef struct packed {
    logic [LinkW-1:0]      link_sweep;
    logic [LinkW-1:0]      link_time;
    logic [LinkWidthW-1:0] link_width;
    logic [SnrW-1:0]       trigger_threshold;
    logic [BeamsLog2W-1:0] beams_log2;
  } settings_t;

  // Converted beat; the window is the point widened by the linking lengths
  typedef struct packed {
    logic              is_header;
    logic              last;
    item_header_t      header;
    settings_t         settings;
    point_t            point;
    point_t            window_low;
    point_t            window_high;
    logic [SnrW-1:0]   snr;
    logic [LevelW-1:0] level;
  } beat_t;

endpackage
