// Pintle-TSN shared widths, numbering, wire codes and interface structs
package ptl_pkg;

  // Each build uses only part of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // Ports and classes
  localparam int unsigned NUM_LINKS = 8;
  localparam int unsigned NUM_UPLINKS = 2;
  localparam int unsigned NUM_NET_PORTS = NUM_LINKS + NUM_UPLINKS;
  localparam int unsigned NUM_PORTS = NUM_NET_PORTS + 1;
  localparam int unsigned PORT_W = 4;
  localparam int unsigned UPLINK_PORT_BASE = NUM_LINKS;
  localparam int unsigned HOST_PORT = NUM_NET_PORTS;

  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned QUEUE_W = 7;

  // Contexts: link i express 2i, link i preemptable 2i+1, uplink j 16+j,
  // host 18. Ingress and egress use the same numbering.
  localparam int unsigned NUM_CTX = 2 * NUM_LINKS + NUM_UPLINKS + 1;
  localparam int unsigned CTX_W = 5;
  localparam int unsigned UPLINK_CTX_BASE = 2 * NUM_LINKS;
  localparam int unsigned HOST_CTX = UPLINK_CTX_BASE + NUM_UPLINKS;

  // Buffer
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned CELL_BITS = 8 * CELL_BYTES;
  localparam int unsigned BEAT_BITS = 256;
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned WORDS_PER_CELL = CELL_BITS / WORD_BITS;
  localparam int unsigned NUM_CELLS = 8192;
  localparam int unsigned CELL_W = 13;
  localparam int unsigned NUM_DESC = 8192;
  localparam int unsigned DESC_W = 13;
  localparam int unsigned GEN_W = 4;

  // Frame length counts the bytes stored, from the destination address to
  // the end of the payload. The FCS is never stored.
  localparam int unsigned LEN_W = 11;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned MAX_FRAME_BYTES = 1518;
  localparam int unsigned CELL_CNT_W = 5;
  localparam int unsigned REFCNT_W = 4;

  // Streams and tables
  localparam int unsigned NUM_STREAMS = 1024;
  localparam int unsigned STREAM_W = 10;
  localparam int unsigned NUM_METERS = 256;
  localparam int unsigned METER_W = 8;
  localparam int unsigned FDB_SETS = 1024;
  localparam int unsigned FDB_SET_W = 10;
  localparam int unsigned FDB_WAYS = 4;
  localparam int unsigned VID_W = 12;
  localparam int unsigned NUM_VLANS = 4096;
  localparam int unsigned GCL_ENTRIES = 256;
  localparam int unsigned GCL_W = 8;

  // Endpoint link
  localparam int unsigned LINK_SEQ_W = 12;
  localparam int unsigned LINK_FRAG_W = 5;
  localparam int unsigned LINK_MAX_PAYLOAD = 256;
  localparam int unsigned LINK_REPLAY_BYTES = 4096;
  localparam int unsigned CREDIT_W = 16;

  // Time
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 30;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned NS_PER_SEC = 1_000_000_000;

  // Register bus
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [DESC_W-1:0] desc_idx_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [VID_W-1:0] vid_t;
  typedef logic [47:0] mac_t;
  typedef logic [NUM_PORTS-1:0] port_mask_t;

  // Compact time: low two bits of the seconds and the nanoseconds. Wide
  // enough to restore full time anywhere within one second of the stamp.
  typedef logic [31:0] ctime_t;

  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } ptp_time_t;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } tod_t;

  // Port crossing word
  typedef enum logic [2:0] {
    WERR_NONE      = 3'd0,
    WERR_CRC       = 3'd1,
    WERR_FRAMING   = 3'd2,
    WERR_LENGTH    = 3'd3,
    WERR_TRUNCATED = 3'd4,
    WERR_OVERFLOW  = 3'd5,
    WERR_NO_SPACE  = 3'd6
  } word_err_e;

  // The first word of every frame (sof) is a metadata word. bytes gives the
  // valid bytes of an eof word (0 means 8). On ingress err on the eof word
  // marks a bad frame, and such a word may carry no data. On egress err on
  // the eof word is the poison flag. ctx is set for express.
  typedef struct packed {
    logic [WORD_BITS-1:0] data;
    logic                 sof;
    logic                 eof;
    logic [2:0]           bytes;
    word_err_e            err;
    logic                 express;
  } xword_t;

  // Ingress metadata word. For uplinks seq_or_tag is the R-tag sequence
  // number the MAC removed. For the host port it is {ts_req, 7'b0, ts_tag}.
  typedef struct packed {
    logic [NUM_NET_PORTS-1:0] dest_mask;
    logic                     directed;
    logic                     class_valid;
    class_t                   tclass;
    logic                     rtag_valid;
    logic [15:0]              seq_or_tag;
    ctime_t                   ts;
  } in_meta_t;

  // Egress metadata word. The frame may start once the port time reaches
  // win_open (seconds bit 0 and nanoseconds), and no later than win_open plus
  // win_span units of 4 ns. A span of all ones has no close. The unit is
  // below one port clock, so a port loses less than a clock of its window to
  // the rounding. For uplinks seq_or_tag is the R-tag sequence to insert. For
  // transmit timestamps it is {8'b0, ts_tag}. Links insert no R-tag, so on a
  // link bit META_RESUME_BIT of seq_or_tag marks the first copy dispatched to
  // a preemptable context after a put-back. The context kind travels in the
  // crossing word's own express flag.
  localparam int unsigned WIN_SPAN_W = 11;
  localparam int unsigned WIN_UNIT_SHIFT = 2;
  localparam int unsigned WIN_UNIT_NS = 1 << WIN_UNIT_SHIFT;
  localparam int unsigned META_RESUME_BIT = 15;

  typedef struct packed {
    logic                  gated;
    logic [NS_W:0]         win_open;
    logic [WIN_SPAN_W-1:0] win_span;
    class_t                tclass;
    logic                  rtag_valid;
    logic                  ts_req;
    logic [15:0]           seq_or_tag;
  } eg_meta_t;

  // Egress metadata word of the host context, which carries the ingress
  // port and receive stamp for the host's sideband instead of a window
  typedef struct packed {
    logic [15:0] rsvd;
    logic        ts_req;
    logic [7:0]  ts_tag;
    port_t       in_port;
    class_t      tclass;
    ctime_t      ts;
  } host_eg_meta_t;

  // Events that cross between a port and the core
  typedef enum logic [3:0] {
    EVT_NONE            = 4'd0,
    EVT_STARTED         = 4'd1,
    EVT_DONE            = 4'd2,
    EVT_MISS            = 4'd3,
    EVT_CREDIT_RETURN   = 4'd4,
    EVT_CREDIT_SYNC     = 4'd5,
    EVT_CREDIT_GRANT    = 4'd6,
    EVT_CREDIT_GIVEBACK = 4'd7,
    EVT_LINK_STATE      = 4'd8,
    EVT_TX_TSTAMP       = 4'd9,
    EVT_STAT            = 4'd10,
    EVT_ERROR           = 4'd11,
    EVT_HOLD            = 4'd12,
    EVT_RESYNC          = 4'd13,
    EVT_PUTBACK         = 4'd14
  } evt_kind_e;

  // Codes of EVT_DONE from a link
  localparam logic [7:0] DONE_SENT = 8'd0;
  localparam logic [7:0] DONE_LOST = 8'd1;

  typedef struct packed {
    evt_kind_e   kind;
    logic        express;
    class_t      tclass;
    logic [7:0]  code;
    logic [31:0] value;
  } port_evt_t;

  // Value of EVT_LINK_STATE from an endpoint link
  typedef struct packed {
    logic [27:0] rsvd;
    logic        kept;
    logic [1:0]  state;
    logic        up;
  } link_state_value_t;

  // Code of EVT_LINK_STATE from an uplink, the fault it receives
  localparam logic [1:0] FAULT_NONE = 2'd0;
  localparam logic [1:0] FAULT_LOCAL = 2'd1;
  localparam logic [1:0] FAULT_REMOTE = 2'd2;

  // Stream identification and forwarding
  typedef struct packed {
    mac_t        da;
    mac_t        sa;
    logic        vlan_tagged;
    logic [2:0]  pcp;
    vid_t        vid;
    logic [15:0] ethertype;
    class_t      tclass;
    logic        express;
    logic        da_multicast;
    logic        da_broadcast;
  } parse_t;

  typedef struct packed {
    ctx_t         ctx;
    port_t        port;
    logic         class_valid;
    class_t       tclass;
    logic [255:0] header;
  } hdr_req_t;

  typedef struct packed {
    port_mask_t dest_mask;
    logic       hit;
    logic       flood;
    logic       stream_valid;
    stream_t    stream;
    logic       vlan_member;
  } fdb_rsp_t;

  typedef struct packed {
    ctx_t     ctx;
    parse_t   parse;
    fdb_rsp_t fdb;
  } lookup_rsp_t;

  typedef struct packed {
    mac_t  sa;
    vid_t  vid;
    port_t port;
  } learn_t;

  // Buffer interfaces
  typedef struct packed {
    cell_t                idx;
    cell_t                next;
    cell_t                head;
    logic [GEN_W-1:0]     gen;
    logic                 first;
    logic                 last;
    logic                 express;
    logic [CELL_BITS-1:0] data;
  } cell_wr_t;

  typedef struct packed {
    cell_t idx;
    ctx_t  tag;
    logic  express;
  } cell_rd_t;

  // One response a cycle, beat 0 then beat 1 of the same cell. next is valid
  // with beat 0.
  typedef struct packed {
    ctx_t                 tag;
    logic                 beat;
    logic [BEAT_BITS-1:0] data;
    cell_t                next;
    logic                 ecc_corrected;
    logic                 ecc_fatal;
  } cell_rsp_t;

  typedef struct packed {
    logic [37:0] rsvd;
    logic        ts_req;
    logic [7:0]  ts_tag;
    ctime_t      ts;
    logic [15:0] rtag_seq;
    logic        rtag_valid;
    logic        express;
    class_t      tclass;
    port_t       in_port;
    len_t        len;
    cell_t       head;
  } desc_t;

  typedef struct packed {
    cell_t                 head;
    logic [REFCNT_W-1:0]   count;
    logic [CELL_CNT_W-1:0] cells;
    port_t                 in_port;
    class_t                tclass;
  } ref_set_t;

  typedef struct packed {
    desc_idx_t             desc;
    cell_t                 head;
    port_t                 eg_port;
    class_t                tclass;
    logic [CELL_CNT_W-1:0] cells;
    logic                  flushed;
  } release_t;

  typedef struct packed {
    port_t                 in_port;
    class_t                tclass;
    logic [CELL_CNT_W-1:0] cells;
  } freed_t;

  // Commit pipeline
  typedef struct packed {
    ctx_t                  ctx;
    port_t                 in_port;
    cell_t                 head;
    logic [GEN_W-1:0]      gen;
    len_t                  len;
    logic [CELL_CNT_W-1:0] cells;
    word_err_e             err;
    logic                  truncated;
    in_meta_t              meta;
    parse_t                parse;
    fdb_rsp_t              fdb;
  } commit_t;

  typedef struct packed {
    desc_idx_t desc;
    len_t      len;
    cell_t     head;
  } qentry_t;

  // A copy of an uplink frame goes ahead of put-backs
  typedef struct packed {
    logic    uplink;
    queue_t  qid;
    qentry_t entry;
  } enq_t;

  typedef struct packed {
    ctx_t     ctx;
    queue_t   qid;
    qentry_t  entry;
    eg_meta_t meta;
  } dispatch_t;

  // Drop reasons
  typedef enum logic [4:0] {
    DROP_NONE          = 5'd0,
    DROP_CRC           = 5'd1,
    DROP_RUNT          = 5'd2,
    DROP_OVERSIZE      = 5'd3,
    DROP_FRAMING       = 5'd4,
    DROP_TRUNCATED     = 5'd5,
    DROP_NO_ROUTE      = 5'd6,
    DROP_VLAN          = 5'd7,
    DROP_FILTER        = 5'd8,
    DROP_GATE          = 5'd9,
    DROP_SDU           = 5'd10,
    DROP_METER         = 5'd11,
    DROP_DUPLICATE     = 5'd12,
    DROP_ROGUE         = 5'd13,
    DROP_LATE          = 5'd14,
    DROP_OUT_OF_ORDER  = 5'd15,
    DROP_NO_SPACE      = 5'd16,
    DROP_NO_DESC       = 5'd17,
    DROP_FANOUT        = 5'd18,
    DROP_PORT_DOWN     = 5'd19,
    DROP_POISON        = 5'd20,
    DROP_FIFO_OVERFLOW = 5'd21
  } drop_reason_e;

  localparam int unsigned NUM_DROP_REASONS = 22;

  typedef struct packed {
    drop_reason_e reason;
    port_t        port;
    logic         stream_valid;
    stream_t      stream;
  } drop_evt_t;

  // Errors with a sticky status bit and first-error capture
  typedef enum logic [4:0] {
    ERR_NONE          = 5'd0,
    ERR_REPLAY_LIMIT  = 5'd1,
    ERR_REPLAY_ECC    = 5'd2,
    ERR_CREDIT_OVER   = 5'd3,
    ERR_CREDIT_UNDER  = 5'd4,
    ERR_CELL_ECC      = 5'd5,
    ERR_DESC_ECC      = 5'd6,
    ERR_LINK_ECC      = 5'd7,
    ERR_FRAME_ECC     = 5'd8,
    ERR_LEAK          = 5'd9,
    ERR_FIFO_OVERFLOW = 5'd10,
    ERR_PORT_DOWN     = 5'd11,
    ERR_GCL_SWAP      = 5'd12,
    ERR_QLINK_ECC     = 5'd13,
    ERR_OWNER_ECC     = 5'd14,
    ERR_CONFIG        = 5'd15
  } err_kind_e;

  localparam int unsigned NUM_ERR_KINDS = 16;

  typedef struct packed {
    err_kind_e   kind;
    port_t       port;
    logic [15:0] index;
  } err_evt_t;

  // Core register bus, one access outstanding
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [REG_ADDR_W-1:0]   addr;
    logic [REG_DATA_W-1:0]   wdata;
    logic [REG_DATA_W/8-1:0] wstrb;
  } reg_req_t;

  typedef struct packed {
    logic                  ack;
    logic                  err;
    logic [REG_DATA_W-1:0] rdata;
  } reg_rsp_t;

  // Quasi-static configuration
  typedef struct packed {
    logic                           enable;
    vid_t                           pvid;
    logic [NUM_CLASSES*CLASS_W-1:0] pcp_to_class;
    logic [NUM_CLASSES-1:0]         express_classes;
    logic [NUM_CLASSES-1:0]         hold_classes;
    logic [15:0]                    down_holdoff_us;
  } port_cfg_t;

  typedef struct packed {
    logic [15:0] rtag_ethertype;
    logic [LEN_W:0] max_frame;
    logic [NS_W-1:0] sync_period_ns;
    logic [15:0] replay_timeout_ns;
    logic [3:0] replay_limit;
  } global_cfg_t;

  // Host stream sideband, valid with the first beat of a frame
  typedef struct packed {
    logic                     directed;
    logic [NUM_NET_PORTS-1:0] dest_mask;
    logic                     class_valid;
    class_t                   tclass;
    logic                     ts_req;
    logic [7:0]               ts_tag;
  } host_tuser_in_t;

  typedef struct packed {
    logic [2:0] rsvd;
    port_t      in_port;
    class_t     tclass;
    tod_t       ts;
  } host_tuser_out_t;

  localparam int unsigned HOST_TUSER_IN_W = $bits(host_tuser_in_t);
  localparam int unsigned HOST_TUSER_OUT_W = $bits(host_tuser_out_t);

  // Endpoint link wire codes. A K flag marks a byte as a control symbol.
  localparam logic [7:0] K_IDLE = 8'hBC;
  localparam logic [7:0] K_SLF = 8'hFB;
  localparam logic [7:0] K_SCB = 8'h5C;
  localparam logic [7:0] K_END_LAST = 8'hFD;
  localparam logic [7:0] K_END_MORE = 8'hF7;
  localparam logic [7:0] K_ABORT = 8'hFE;

  typedef enum logic [3:0] {
    CB_ACK    = 4'd1,
    CB_NAK    = 4'd2,
    CB_CREDIT = 4'd3,
    CB_SYNC   = 4'd4,
    CB_INIT   = 4'd5
  } cb_type_e;

  typedef struct packed {
    logic [3:0]             version;
    logic                   express;
    class_t                 tclass;
    logic [LINK_SEQ_W-1:0]  seq;
    logic [LINK_FRAG_W-1:0] frag;
    logic                   first;
    logic [5:0]             rsvd;
  } link_hdr_t;

  typedef struct packed {
    cb_type_e    cb_type;
    logic        flag;
    class_t      tclass;
    logic [7:0]  aux;
    logic [15:0] value;
  } link_cb_t;

  // R-tag default
  localparam logic [15:0] RTAG_ETHERTYPE_DEFAULT = 16'hF1C1;

  // Helpers
  function automatic logic [CELL_CNT_W-1:0] cells_of(input len_t len);
    return CELL_CNT_W'((len + len_t'(CELL_BYTES - 1)) >> 6);
  endfunction

  // Admission thresholds, a reservation plus the unpromised free cells
  // times 2^(alpha - ALPHA_EXP_ONE)
  typedef struct packed {
    logic [CELL_W:0] reserve;
    logic [3:0]      alpha;
  } threshold_t;

  localparam logic [3:0] ALPHA_EXP_ONE = 4'd8;
  localparam threshold_t IN_THRESHOLD_RESET = '{
      reserve: (CELL_W + 1)'(128),
      alpha: ALPHA_EXP_ONE
  };
  localparam threshold_t EG_THRESHOLD_RESET = '{reserve: (CELL_W + 1)'(64), alpha: ALPHA_EXP_ONE};

  // Unpromised pool margins. Uncredited cell takes and the grants stop at
  // POOL_CELL_MARGIN, which holds 14 cells per link between its check and the
  // buffer (12 in its crossing and one ahead in each context). POOL_DESC_MARGIN
  // covers 107 credited frames of up to 10 copies, which are 7 per link
  // crossing, 2 records in each link context, the commit register and the
  // commit pipeline. HOST_HOLD_DESC adds the host frames that already have
  // their cells (two in the host context plus the commit pipeline) at one copy
  // per network port, and uncredited descriptor takes stop there.
  localparam int unsigned GRANT_QUANTUM = 16;
  localparam int unsigned COMMIT_PIPE_FRAMES = 18;
  localparam int unsigned POOL_CELL_MARGIN = 128;
  localparam int unsigned POOL_DESC_MARGIN = 1088;
  localparam int unsigned HOST_FRAMES_IN_FLIGHT = COMMIT_PIPE_FRAMES + 2;
  localparam int unsigned HOST_HOLD_DESC = POOL_DESC_MARGIN + HOST_FRAMES_IN_FLIGHT * NUM_NET_PORTS;
  localparam int unsigned GRANT_DESC_RESERVE = 1536;
  // Cells of one tagged frame of 1,522 bytes, the least a hold class is
  // allowed to be granted
  localparam int unsigned LONG_PACKET_CELLS = 24;

  // Statistics indices
  localparam int unsigned STATS_PORT_STRIDE = 64;
  localparam int unsigned STATS_RX_FRAMES = 0;
  localparam int unsigned STATS_RX_BYTES = 1;
  localparam int unsigned STATS_TX_FRAMES = 2;
  localparam int unsigned STATS_TX_BYTES = 3;
  localparam int unsigned STATS_CRC_ERRORS = 4;
  localparam int unsigned STATS_FRAMING_ERRORS = 5;
  localparam int unsigned STATS_SEQUENCE_ERRORS = 6;
  localparam int unsigned STATS_BLOCK_ERRORS = 7;
  localparam int unsigned STATS_NAKS_SENT = 8;
  localparam int unsigned STATS_NAKS_RECEIVED = 9;
  localparam int unsigned STATS_TIMER_REPLAYS = 10;
  localparam int unsigned STATS_RESENT = 11;
  localparam int unsigned STATS_LINK_UPS = 12;
  localparam int unsigned STATS_RESYNC_DROPPED = 13;
  localparam int unsigned STATS_PROTOCOL_ERRORS = 14;
  localparam int unsigned STATS_REPLAY_CORRECTED = 15;
  localparam int unsigned STATS_CREDIT_CLAMPS = 16;
  localparam int unsigned STATS_WINDOW_MISSES = 17;
  localparam int unsigned STATS_GATE_ABORTS = 18;
  localparam int unsigned STATS_CUTS = 19;
  localparam int unsigned STATS_REPLACED_COPIES = 20;
  localparam int unsigned STATS_DROP_BASE = 32;
  localparam int unsigned STATS_GLOBAL_BASE = 'h2C0;
  localparam int unsigned STATS_QLINK_CORRECTED = STATS_GLOBAL_BASE + 4;
  localparam int unsigned STATS_QLINK_SECOND_COPY = STATS_GLOBAL_BASE + 10;
  localparam int unsigned STATS_QLINK_LOST = STATS_GLOBAL_BASE + 11;

  function automatic logic [15:0] stats_port_index(input port_t port, input int unsigned counter);
    return 16'(STATS_PORT_STRIDE * port + counter);
  endfunction

  // Register write with byte strobes: merged value, and the bits written.
  // The caller has already decoded valid, write and the address.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [REG_DATA_W-1:0] reg_merge(input logic [REG_DATA_W-1:0] old_value,
                                                      input reg_req_t req);
    logic [REG_DATA_W-1:0] merged;
    for (int unsigned b = 0; b < REG_DATA_W / 8; b++) begin
      merged[8*b+:8] = req.wstrb[b] ? req.wdata[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [REG_DATA_W-1:0] reg_wbits(input reg_req_t req);
    logic [REG_DATA_W-1:0] bits;
    for (int unsigned b = 0; b < REG_DATA_W / 8; b++) begin
      bits[8*b+:8] = req.wstrb[b] ? req.wdata[8*b+:8] : 8'd0;
    end
    return bits;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic queue_t queue_of(input port_t port, input class_t tclass);
    return queue_t'({port, tclass});
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
