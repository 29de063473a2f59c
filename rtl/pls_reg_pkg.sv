// Token bucket formats shared by the regulator and the register file.
package pls_reg_pkg;
  import pls_pkg::*;

  // BUCKETS
  localparam int unsigned NumBuckets = 2;
  localparam int unsigned BucketLock = 0;  // one token per grant
  localparam int unsigned BucketQuiesce = 1;  // one token per quiesced cycle

  // A sweep visits every tenant once per NumTenants cycles, so a level kept in
  // 1/NumTenants of a token grows by exactly the rate per tenant-cycle.
  localparam int unsigned LevelFracW = TenantW;
  localparam int unsigned RateW = 16;
  localparam int unsigned DepthW = 24;
  localparam int unsigned LevelW = 32;

  typedef logic [RateW-1:0] rate_t;
  typedef logic [DepthW-1:0] depth_t;
  typedef logic signed [LevelW-1:0] level_t;

  typedef enum logic [1:0] {
    ModeOff      = 2'd0,
    ModeThrottle = 2'd1,
    ModeDeny     = 2'd2,
    ModeOffAlias = 2'd3   // reserved encoding, behaves as off
  } bucket_mode_e;

  typedef struct packed {
    bucket_mode_e mode;
    depth_t       depth;
    rate_t        rate;
  } bucket_cfg_t;

  // Fields written through the tenant window
  typedef enum logic [2:0] {
    FieldLockRate     = 3'd0,
    FieldLockDepth    = 3'd1,
    FieldQuiesceRate  = 3'd2,
    FieldQuiesceDepth = 3'd3,
    FieldMode         = 3'd4
  } bucket_field_e;

endpackage
