// Port transmit types
package ins_tx_pkg;
  import ins_pkg::*;

  // Output queue storage
  localparam int TXQ_BANKS = 8;
  localparam int TXQ_BANK_DEPTH = TXQ_CELLS / TXQ_BANKS;
  localparam int TXQ_ADDR_W = $clog2(TXQ_CELLS);
  localparam int TXQ_COUNT_W = $clog2(TXQ_CELLS + 1);
  localparam int NUM_QUEUES = NUM_VCS * NUM_CLASSES;
  localparam int POSTED = int'(CLS_P);
  localparam int NON_POSTED = int'(CLS_NP);
  localparam int COMPLETION = int'(CLS_CPL);
  localparam int QUEUE_W = $clog2(NUM_QUEUES);

  // Posted count carried by NP and CPL TLPs
  localparam int POST_TAG_W = 10;

  // Class caps over the whole queue, per VC
  localparam int CAP_P = 128;
  localparam int CAP_NP = 64;
  localparam int CAP_CPL = 64;

  // Descriptors per queue. The room holds back one beat of first cells, because the
  // reorder buffer sees the room a cycle late and can refill its flight allowance
  // with the TLPs whose first cells arrive in that cycle.
  localparam int TXQ_DESC_MARGIN = CELLS_PER_BEAT;
  localparam int TXQ_DESC_DEPTH = 16 + TXQ_DESC_MARGIN;
  localparam int TXQ_DESC_CNT_W = $clog2(TXQ_DESC_DEPTH + 1);
  localparam int TXQ_DESC_PTR_W = $clog2(TXQ_DESC_DEPTH);

  // Cell lists, one per descriptor place, in two banks by the parity of the place
  localparam int LIST_BANKS = 2;
  localparam int LIST_BANK_DEPTH = NUM_QUEUES * TXQ_DESC_DEPTH / LIST_BANKS;
  localparam int LIST_INDEX_W = $clog2(LIST_BANK_DEPTH);

  // INTx message codes
  localparam logic [7:0] MSG_ASSERT_INTA = 8'h20;
  localparam logic [7:0] MSG_DEASSERT_INTA = 8'h24;

  // PME_TO_Ack, a gathered message without data
  localparam logic [4:0] TYPE_MSG_GATHER = 5'b10101;
  localparam logic [7:0] MSG_PME_TO_ACK = 8'h1B;

  // One queued TLP, the fields that the pick reads
  typedef struct packed {
    logic [PORT_W-1:0]      src;
    logic                   ro;
    logic [NCELLS_W-1:0]    ncells;
    logic [TLP_DCRED_W-1:0] data_credits;
    logic [POST_TAG_W-1:0]  posted_tag;
    logic                   intx;
    logic [1:0]             intx_pin;
    logic                   intx_assert;
    logic                   pme_ack;
  } tx_desc_t;

  // Cell addresses of one queued TLP, and the fields read only after the pick
  typedef struct packed {
    logic [PORT_W-1:0]                        src;
    logic [TLP_DW_W-1:0]                      dwords;
    logic [MAX_TLP_CELLS-1:0][TXQ_ADDR_W-1:0] cells;
  } tx_list_t;

  // Header facts taken from a TLP's first cell
  typedef struct packed {
    logic [TLP_DCRED_W-1:0] data_credits;
    logic                   intx;
    logic [1:0]             intx_pin;
    logic                   intx_assert;
    logic                   pme_ack;
  } tx_hdr_info_t;

  // Decode the first header dword and the message code
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the format, type, length and message code fields are read
  function automatic tx_hdr_info_t decode_header(input logic [CELL_W-1:0] first_cell);
    tx_hdr_info_t info;
    logic [2:0] fmt;
    logic [4:0] tlp_type;
    logic [9:0] length;
    logic [7:0] code;
    logic [10:0] length_dw;
    fmt               = first_cell[31:29];
    tlp_type          = first_cell[28:24];
    length            = first_cell[9:0];
    code              = first_cell[39:32];

    // A length of zero means 1024 dwords
    length_dw         = (length == '0) ? 11'd1024 : {1'b0, length};
    info.data_credits = fmt[1] ? TLP_DCRED_W'((length_dw + 11'd3) >> 2) : '0;

    // Assert_INTx and Deassert_INTx are local-routed messages without data
    info.intx         = !fmt[1] && (tlp_type == 5'b10100) && (code[7:3] == 5'b00100);
    info.intx_pin     = code[1:0];
    info.intx_assert  = !code[2];
    info.pme_ack      = !fmt[1] && (tlp_type == TYPE_MSG_GATHER) && (code == MSG_PME_TO_ACK);
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Credit-limit test of the base specification, modulo the field size. The limit less
  // the consumed count is formed first, so it is ready before the TLP's need arrives.
  function automatic logic credit_fits_hdr(input logic [HDR_CRED_W-1:0] limit,
                                           input logic [HDR_CRED_W-1:0] consumed,
                                           input logic [HDR_CRED_W-1:0] need);
    logic [HDR_CRED_W-1:0] diff;
    diff = (limit - consumed) - need;
    return diff <= {1'b1, {(HDR_CRED_W - 1) {1'b0}}};
  endfunction

  function automatic logic credit_fits_data(input logic [DATA_CRED_W-1:0] limit,
                                            input logic [DATA_CRED_W-1:0] consumed,
                                            input logic [DATA_CRED_W-1:0] need);
    logic [DATA_CRED_W-1:0] diff;
    diff = (limit - consumed) - need;
    return diff <= {1'b1, {(DATA_CRED_W - 1) {1'b0}}};
  endfunction

  // One cell leaving the write skid in arrival order, with its address, its place in its
  // TLP, its cell list bank, and the posted tag and header facts of its TLP
  typedef struct packed {
    logic                  valid;
    logic                  last;
    logic                  stale;
    logic                  bank;
    logic [NCELLS_W-1:0]   index;
    cell_meta_t            meta;
    logic [TXQ_ADDR_W-1:0] addr;
    logic [POST_TAG_W-1:0] posted_tag;
    tx_hdr_info_t          info;
  } tx_ret_t;

  // One picked TLP, or two of one queue, on their way to the output stage
  localparam int JOB_CELLS_W = NCELLS_W + 1;

  typedef struct packed {
    logic                      local_tlp;
    logic [QUEUE_W-1:0]        queue_id;
    logic [TXQ_DESC_PTR_W-1:0] place;
    tlp_class_e                cls;
    logic [NCELLS_W-1:0]       ncells;
    logic [TLP_DW_W-1:0]       dwords;
    logic                      pair;
    logic [NCELLS_W-1:0]       ncells_b;
    logic                      discard;
    logic                silent;
    logic                edit;
    logic [7:0]          code;
  } tx_job_t;

  // One cell place in the output window
  typedef struct packed {
    logic [TXQ_ADDR_W-1:0] addr;
    logic [QUEUE_W-1:0]    queue_id;
    logic                  local_tlp;
    logic                  first;
    logic                  last;
    logic [PORT_W-1:0]     src;
    tlp_class_e            cls;
    logic [TLP_DW_W-1:0]   dwords;
    logic                  discard;
    logic                  silent;
    logic                  edit;
    logic [7:0]            code;
  } tx_slot_t;

endpackage
