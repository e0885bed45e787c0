// Switch-wide types
package ins_pkg;

  // Sizes
  localparam int MAX_PORTS = 16;
  localparam int PORT_W = 4;
  localparam int MAX_PLANES = 4;
  localparam int PLANE_W = 2;
  localparam int NUM_VCS = 2;
  localparam int VC_W = 1;
  localparam int NUM_CLASSES = 3;
  localparam int NUM_TCS = 8;

  // Port datapath and cells
  localparam int BEAT_W = 1024;
  localparam int NUM_SEGS = 2;
  localparam int SEG_W = 512;
  localparam int SEG_DW = 16;
  localparam int DW_IDX_W = 4;
  localparam int CELL_W = 256;
  localparam int CELL_DW = 8;
  localparam int CELLS_PER_SEG = 2;
  localparam int CELLS_PER_BEAT = 4;
  localparam int MAX_TLP_CELLS = 9;
  localparam int NCELLS_W = 4;
  localparam int MAX_TLP_DW = 69;
  localparam int TLP_DW_W = 7;
  localparam int MAX_PAYLOAD_BYTES = 256;
  localparam int TLP_BYTES_W = 9;
  localparam int HDR_W = 128;

  // Flow-control credits
  localparam int HDR_CRED_W = 8;
  localparam int DATA_CRED_W = 12;
  localparam int TLP_DCRED_W = 5;
  localparam int RET_HDR_W = 3;
  localparam int RET_DATA_W = 7;

  // Ingress buffer
  localparam int IBUF_CELLS = 1024;
  localparam int IBUF_ADDR_W = 10;
  localparam int IBUF_BANKS = 16;
  localparam int IBUF_BCAST_SLOTS = 8;
  localparam int IBUF_TAGS = 384;
  localparam int DESC_TAG_W = $clog2(IBUF_TAGS);

  // A tag past the tag space has its second bit cleared, which keeps an address that is still
  // unknown in reset inside the per-tag tables. Tags in the space pass unchanged when the
  // space is a power of two or three times one, as 384 is.
  function automatic logic [DESC_TAG_W-1:0] ibuf_tag_fold(input logic [DESC_TAG_W-1:0] tag);
    logic [DESC_TAG_W-1:0] folded;
    folded = tag;
    if ((IBUF_TAGS != (1 << DESC_TAG_W)) && tag[DESC_TAG_W-1]) begin
      folded[DESC_TAG_W-2] = 1'b0;
    end
    return folded;
  endfunction

  // Ordering
  localparam int SEQ_W = 12;
  localparam int RESV_WINDOW = 64;
  localparam int RID_HASH_W = 3;
  localparam int RID_W = 16;

  // Reorder buffer and output queue
  localparam int RESEQ_CELLS = 512;
  localparam int RESEQ_FLOOR = 16;
  localparam int RESEQ_SHARED = 256;
  localparam int TXQ_CELLS = 512;
  localparam int DEPTH_W = 10;

  // The release copy holds at most this many TLPs between release and the handover of their
  // first cell, and an output queue with as many free descriptors reports its whole cell room
  localparam int COPY_FLIGHT_TLPS = 12;

  // Balancer
  localparam int NUM_BUCKETS = 256;
  localparam int BUCKET_W = 8;
  localparam int BAL_LATENCY = 2;
  localparam int RESV_LATENCY = 3;
  localparam int PLANE_GRANTS = 2;
  localparam int DRAIN_HOLD = 4;
  localparam int WAIT_W = 5;
  localparam int PLANE_CREDITS = 5;
  localparam int PLANE_CREDIT_W = $clog2(PLANE_CREDITS + 1);

  // Core reset tree: edges after the first that samples i_rst_n high before a beat is taken
  localparam int RST_TREE_CYCLES = 4;

  // Registers
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // Enumerations
  typedef enum logic [1:0] {
    CLS_P   = 2'd0,
    CLS_NP  = 2'd1,
    CLS_CPL = 2'd2
  } tlp_class_e;

  typedef enum logic [2:0] {
    ACT_FWD   = 3'd0,
    ACT_BCAST = 3'd1,
    ACT_LOCAL = 3'd2,
    ACT_UR    = 3'd3,
    ACT_DROP  = 3'd4
  } route_action_e;

  typedef enum logic [1:0] {
    ROLE_DOWN = 2'd0,
    ROLE_UP   = 2'd1,
    ROLE_ISW  = 2'd2
  } port_role_e;

  typedef enum logic [1:0] {
    PLANE_ACTIVE   = 2'd0,
    PLANE_DRAINING = 2'd1,
    PLANE_DISABLED = 2'd2
  } plane_state_e;

  typedef enum logic [2:0] {
    ERR_NONE      = 3'd0,
    ERR_MALFORMED = 3'd1,
    ERR_OVERFLOW  = 3'd2,
    ERR_UR        = 3'd3,
    ERR_UNEXP_CPL = 3'd4,
    ERR_POISONED  = 3'd5
  } err_kind_e;

  // Metadata carried beside every cell from the ingress reader to ins_tx
  typedef struct packed {
    logic [PORT_W-1:0]   src;
    logic [PORT_W-1:0]   dst;
    logic [VC_W-1:0]     vc;
    tlp_class_e          cls;
    logic [SEQ_W-1:0]    seq;
    logic [SEQ_W-1:0]    barrier;
    logic                ro;
    logic                ido;
    logic                pool;
    logic [NCELLS_W-1:0] ncells;
    logic [TLP_DW_W-1:0] dwords;
  } cell_meta_t;

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    cell_meta_t        meta;
    logic [CELL_W-1:0] data;
  } cell_t;

  // ins_rx to ins_ibuf
  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [CELL_W-1:0] data;
  } rx_cell_t;

  typedef struct packed {
    logic                   valid;
    route_action_e          action;
    logic [PORT_W-1:0]      egress;
    logic [MAX_PORTS-1:0]   dest_mask;
    logic [VC_W-1:0]        vc;
    tlp_class_e             cls;
    logic                   ro;
    logic                   ido;
    logic [RID_W-1:0]       rid;
    logic [BUCKET_W-1:0]    bucket;
    logic [NCELLS_W-1:0]    ncells;
    logic [TLP_DW_W-1:0]    dwords;
    logic [TLP_DCRED_W-1:0] data_credits;
  } rx_desc_t;

  typedef struct packed {
    logic [RET_HDR_W-1:0]  hdr;
    logic [RET_DATA_W-1:0] data;
  } credit_ret_t;

  // Ingress buffer descriptor: every cell of the TLP, its credits and broadcast slot
  localparam int IBUF_SLOT_W = 3;

  typedef struct packed {
    logic [MAX_TLP_CELLS-1:0][IBUF_ADDR_W-1:0] cells;
    logic [TLP_DCRED_W-1:0]                    dcred;
    logic                                      bcast;
    logic [IBUF_SLOT_W-1:0]                    slot;
  } ibuf_desc_t;

  // ins_ibuf to ins_seq
  typedef struct packed {
    logic                  valid;
    logic [DESC_TAG_W-1:0] tag;
    logic [PORT_W-1:0]     egress;
    logic [VC_W-1:0]       vc;
    tlp_class_e            cls;
    logic                  ro;
    logic                  ido;
    logic [RID_HASH_W-1:0] rid_hash;
    logic [BUCKET_W-1:0]   bucket;
    logic [NCELLS_W-1:0]   ncells;
    logic [TLP_DW_W-1:0]   dwords;
  } voq_desc_t;

  // ins_seq to ins_ibuf
  typedef struct packed {
    logic                  valid;
    logic [DESC_TAG_W-1:0] tag;
    logic [PLANE_W-1:0]    plane;
    cell_meta_t            meta;
  } ready_push_t;

  // ins_seq: fields of a queued TLP that only binding needs
  typedef struct packed {
    logic [BUCKET_W-1:0] bucket;
    logic                ro;
    logic                ido;
    logic [TLP_DW_W-1:0] dwords;
    logic [SEQ_W-1:0]    barrier;
  } seq_info_t;

  // ins_seq: a list entry, named by its tag and the enqueue lane whose table copy holds it
  typedef struct packed {
    logic                  lane;
    logic [DESC_TAG_W-1:0] tag;
  } seq_ptr_t;

  // ins_seq: link to the next TLP of a stream, with what requests and met pointers need
  typedef struct packed {
    seq_ptr_t            ptr;
    logic [NCELLS_W-1:0] ncells;
    logic [SEQ_W-1:0]    barrier;
    logic                free;
  } seq_link_t;

  // ins_seq and ins_bal
  typedef struct packed {
    logic                valid;
    logic [BUCKET_W-1:0] bucket;
    logic [PORT_W-1:0]   egress;
    logic [VC_W-1:0]     vc;
  } bal_req_t;

  typedef struct packed {
    logic               valid;
    logic [PLANE_W-1:0] plane;
  } bal_rsp_t;

  // Reservation between ins_seq and ins_reseq
  typedef struct packed {
    logic                valid;
    logic [VC_W-1:0]     vc;
    tlp_class_e          cls;
    logic [SEQ_W-1:0]    seq;
    logic [NCELLS_W-1:0] ncells;
    logic                retry;
  } resv_req_t;

  typedef struct packed {
    logic             valid;
    logic             grant;
    logic             pool;
    logic [VC_W-1:0]  vc;
    tlp_class_e       cls;
    logic [SEQ_W-1:0] seq;
  } resv_rsp_t;

  // Request sources of ins_cfg
  localparam logic [1:0] CFG_SRC_NP = 2'd0;
  localparam logic [1:0] CFG_SRC_P = 2'd1;
  localparam logic [1:0] CFG_SRC_UR = 2'd2;

  // Switch-generated TLP of one cell, into an ins_tx local queue
  typedef struct packed {
    logic              valid;
    tlp_class_e        cls;
    logic [3:0]        dwords;
    logic [CELL_W-1:0] data;
  } local_tlp_t;

  // Head of an ins_ibuf local queue, read by ins_cfg
  typedef struct packed {
    logic                valid;
    tlp_class_e          cls;
    logic                ur;
    logic [TLP_DW_W-1:0] dwords;
    logic [CELL_W-1:0]   data;
  } local_head_t;

  // Non-posted request discarded by a link-down egress
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] src;
    logic [CELL_W-1:0] data;
  } tx_ur_t;

  // Peer congestion notice terminated by the switch
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [CELL_W-1:0] data;
  } notice_t;

  // Routing state of one virtual bridge
  typedef struct packed {
    logic [RID_W-1:0] id;
    logic [7:0]  pri_bus;
    logic [7:0]  sec_bus;
    logic [7:0]  sub_bus;
    logic [11:0] mem_base;
    logic [11:0] mem_limit;
    logic [43:0] pref_base;
    logic [43:0] pref_limit;
    logic        mem_en;
    logic        bus_master_en;
    logic [2:0]  mps;
  } bridge_cfg_t;

  typedef struct packed {
    logic             valid;
    err_kind_e        kind;
    logic [HDR_W-1:0] hdr;
  } rx_err_t;

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    err_kind_e         kind;
    logic [HDR_W-1:0]  hdr;
  } err_entry_t;

  // Up to one log entry per segment lane a cycle, and the errors that found no room
  localparam int ERR_LOST_W = 6;

  typedef struct packed {
    err_entry_t [NUM_SEGS-1:0] entry;
    logic [ERR_LOST_W-1:0]     lost;
  } err_log_t;

  typedef struct packed {
    logic                   valid;
    logic [BUCKET_W-1:0]    bucket;
    logic [TLP_BYTES_W-1:0] bytes;
  } prof_t;

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] src;
    logic [VC_W-1:0]   vc;
    logic [RID_W-1:0]  rid;
  } cong_sample_t;

  typedef struct packed {
    logic [1:0] tlps;
    logic [7:0] dwords;
    logic [1:0] drops;
  } stat_t;

  // Settings from ins_mgmt to the core
  typedef struct packed {
    logic [MAX_PLANES-1:0]      plane_enable;
    logic [NUM_VCS-1:0]         vc_adaptive;
    logic [15:0]                prof_window;
    logic [7:0]                 tolerance;
    logic [7:0]                 pair_limit;
    logic [DEPTH_W-1:0]         cong_threshold;
    logic [DEPTH_W-1:0]         cong_hysteresis;
    logic [WAIT_W-1:0]          flag_threshold;
    logic [WAIT_W-1:0]          flag_hysteresis;
    logic [15:0]                notice_interval;
    logic [15:0]                notice_global_interval;
    logic [15:0]                notice_vendor_id;
    logic [NUM_VCS-1:0][3:0]    vc_weight;
    port_role_e [MAX_PORTS-1:0] role;
    logic [PORT_W-1:0]          upstream_port;
    logic [NUM_TCS-1:0]         tc_vc;
  } mgmt_cfg_t;

  // Eight requester-ID classes for ID-based ordering
  function automatic logic [RID_HASH_W-1:0] rid_hash(input logic [RID_W-1:0] rid);
    return rid[2:0] ^ rid[5:3] ^ rid[8:6] ^ rid[11:9] ^ rid[14:12] ^ {2'b00, rid[15]};
  endfunction

  // Head fields of a reorder-buffer list entry
  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic [SEQ_W-1:0]    barrier;
    logic                ro;
    logic                met;
    logic [NCELLS_W-1:0] ncells;
  } reseq_head_t;

endpackage
