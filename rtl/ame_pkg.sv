// Arberth-ME shared sizes, wire layouts and inter-unit records
package ame_pkg;

  // Shared constants are waived as a group, because no single build uses
  // every one of them.
  /* verilator lint_off UNUSEDPARAM */

  // Build options
`ifdef AME_REDUCED
  localparam bit DefFeatAuction = 1'b0;
  localparam bit DefFeatIceberg = 1'b0;
  localparam bit DefFeatStp = 1'b0;
  localparam bit DefFeatSnapshot = 1'b0;
`else
  localparam bit DefFeatAuction = 1'b1;
  localparam bit DefFeatIceberg = 1'b1;
  localparam bit DefFeatStp = 1'b1;
  localparam bit DefFeatSnapshot = 1'b1;
`endif

  // Sizes
  localparam int unsigned NumPorts = 8;
  localparam int unsigned PortW = 3;
  localparam int unsigned NumInstr = 64;
  localparam int unsigned InstrW = 6;
  localparam int unsigned NumOrders = 16384;
  localparam int unsigned HandleW = 14;
  localparam int unsigned NumLevels = 4096;
  localparam int unsigned LevelW = 12;
  localparam int unsigned WindowTicks = 512;
  localparam int unsigned SlotW = 9;
  localparam int unsigned WindowWords = 8;
  localparam int unsigned IngressDepth = 64;
  localparam int unsigned EgressDepth = 256;
  localparam int unsigned ConnW = 6;
  localparam int unsigned BeatW = 64;
  localparam int unsigned KeepW = 8;
  localparam int unsigned MsgW = 256;
  localparam int unsigned MsgBeats = 4;
  localparam int unsigned ReportBeats = 4;
  localparam int unsigned MdBeats = 2;
  localparam int unsigned JnlInputBeats = 6;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned InitCycles = 2048;

  typedef logic [63:0] ts_t;
  typedef logic [63:0] gseq_t;
  typedef logic signed [31:0] price_t;
  typedef logic [31:0] qty_t;
  typedef logic [31:0] clordid_t;
  typedef logic [HandleW-1:0] handle_t;
  typedef logic [LevelW-1:0] level_id_t;
  typedef logic [InstrW-1:0] instr_t;
  // Instrument field of a message or record, repeated whole in a reject
  typedef logic [7:0] msg_instr_t;
  typedef logic [PortW-1:0] session_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [ConnW-1:0] conn_t;

  // Handle field value on the wire for "no handle"
  localparam logic [15:0] WireNoHandle = 16'hffff;

  // --------------------------------------------------------------------------
  // Order-entry message (32 bytes, beat 0 first, little-endian within a beat)
  // --------------------------------------------------------------------------

  typedef enum logic [7:0] {
    MSG_NONE        = 8'h00,
    MSG_NEW_ORDER   = 8'h01,
    MSG_CANCEL      = 8'h02,
    MSG_REPLACE     = 8'h03,
    MSG_MASS_CANCEL = 8'h04,
    MSG_HEARTBEAT   = 8'h05
  } msg_type_e;

  typedef enum logic {
    SIDE_BUY  = 1'b0,
    SIDE_SELL = 1'b1
  } side_e;

  typedef enum logic {
    ORD_LIMIT  = 1'b0,
    ORD_MARKET = 1'b1
  } ord_type_e;

  typedef enum logic [1:0] {
    TIF_DAY  = 2'd0,
    TIF_IOC  = 2'd1,
    TIF_FOK  = 2'd2,
    TIF_RSVD = 2'd3
  } tif_e;

  // Packed MSB first, so the last field is beat 0 bit 0
  typedef struct packed {
    qty_t      quantity;         // beat 3 [63:32]
    price_t    price;            // beat 3 [31:0]
    logic [31:0] orig_or_display;  // beat 2 [63:32]
    clordid_t  clordid;          // beat 2 [31:0]
    logic [8:0] reserved;        // beat 1 [63:55]
    logic      mc_side_filter;   // beat 1 [54]
    logic      mc_instr_filter;  // beat 1 [53]
    logic      post_only;        // beat 1 [52]
    tif_e      tif;              // beat 1 [51:50]
    ord_type_e ord_type;         // beat 1 [49]
    side_e     side;             // beat 1 [48]
    logic [7:0] instrument;      // beat 1 [47:40]
    msg_type_e msg_type;         // beat 1 [39:32]
    logic [31:0] session_seq;    // beat 1 [31:0]
    ts_t       timestamp;        // beat 0
  } order_msg_t;

  // --------------------------------------------------------------------------
  // Internal events and software commands (same 32-byte frame)
  // --------------------------------------------------------------------------

  typedef enum logic [7:0] {
    EV_NONE            = 8'h00,
    EV_TICK            = 8'h01,
    EV_PORT_UP         = 8'h02,
    EV_PORT_DOWN       = 8'h03,
    EV_PORT_DEAD       = 8'h04,
    EV_SLOW_CONSUMER   = 8'h05,
    EV_JOURNAL_STALL   = 8'h06,
    CMD_INSTR_STATE    = 8'h10,
    CMD_SET_TICK       = 8'h11,
    CMD_SET_BANDS      = 8'h12,
    CMD_SET_LIMITS     = 8'h13,
    CMD_SET_REF_PRICE  = 8'h14,
    CMD_RECENTER       = 8'h15,
    CMD_KILL_INSTR     = 8'h16,
    CMD_KILL_SESSION   = 8'h17,
    CMD_UNKILL_SESSION = 8'h18,
    CMD_RESUME_ALL     = 8'h19
  } event_code_e;

  // Argument of CMD_INSTR_STATE
  typedef enum logic [2:0] {
    STATE_CMD_CLOSE   = 3'd0,
    STATE_CMD_PREOPEN = 3'd1,
    STATE_CMD_OPEN    = 3'd2,
    STATE_CMD_HALT    = 3'd3,
    STATE_CMD_RESUME  = 3'd4
  } state_cmd_e;

  typedef struct packed {
    logic [63:0] reserved_hi;  // beat 3
    logic [63:0] arg;          // beat 2
    logic [39:0] reserved;     // beat 1 [63:24]
    logic [7:0]  instrument;   // beat 1 [23:16]
    logic [7:0]  session;      // beat 1 [15:8]
    event_code_e code;         // beat 1 [7:0]
    ts_t         timestamp;    // beat 0
  } event_msg_t;

  // Command as pushed by the register file, before the sequencer stamps it
  typedef struct packed {
    event_code_e code;
    logic [7:0]  session;
    logic [7:0]  instrument;
    logic [63:0] arg;
  } command_t;

  // --------------------------------------------------------------------------
  // Sessions
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    STP_CANCEL_RESTING   = 2'd0,
    STP_CANCEL_AGGRESSOR = 2'd1,
    STP_CANCEL_BOTH      = 2'd2,
    STP_RSVD             = 2'd3
  } stp_action_e;

  // SESSION_CFG register layout, latched into the port-up event
  typedef struct packed {
    logic [15:0] throttle_limit;  // [31:16] messages per window, 0 = off
    logic [4:0]  throttle_shift;  // [15:11] window of 2^shift ns
    logic        cancel_on_disconnect;  // [10]
    stp_action_e stp_action;      // [9:8]
    logic [7:0]  stp_group;       // [7:0] 0 = no STP
  } session_cfg_t;

  typedef enum logic [2:0] {
    PORT_DOWN    = 3'd0,
    PORT_JOINING = 3'd1,
    PORT_LIVE    = 3'd2,
    PORT_LEAVING = 3'd3,
    PORT_DEAD    = 3'd4
  } port_state_e;

  // --------------------------------------------------------------------------
  // Reasons (reject, cancel and session reasons share one code space)
  // --------------------------------------------------------------------------

  typedef enum logic [7:0] {
    RSN_NONE             = 8'd0,
    // session stage
    RSN_SESSION_DISABLED = 8'd1,
    RSN_SESSION_KILLED   = 8'd2,
    RSN_SEQ_DUPLICATE    = 8'd3,
    RSN_SEQ_GAP          = 8'd4,
    RSN_THROTTLED        = 8'd5,
    RSN_BAD_FIELD        = 8'd6,
    RSN_ZERO_QTY         = 8'd7,
    RSN_FEATURE_ABSENT   = 8'd8,
    RSN_NOT_SUPPORTED    = 8'd9,
    // book engine entry
    RSN_INSTR_STATE      = 8'd16,
    RSN_TICK             = 8'd17,
    RSN_STATIC_BAND      = 8'd18,
    RSN_MAX_QTY          = 8'd19,
    RSN_WINDOW           = 8'd20,
    RSN_DUPLICATE_ID     = 8'd21,
    RSN_UNKNOWN_ORDER    = 8'd22,
    RSN_POST_ONLY_CROSS  = 8'd23,
    RSN_ICEBERG_PEAK     = 8'd24,
    RSN_CALL_PHASE       = 8'd25,
    RSN_RECENTER_REFUSED = 8'd26,
    RSN_BAD_COMMAND      = 8'd27,
    // cancel reasons
    RSN_USER_CANCEL      = 8'd32,
    RSN_IOC_REMAINDER    = 8'd33,
    RSN_FOK_KILL         = 8'd34,
    RSN_MARKET_REMAINDER = 8'd35,
    RSN_MAP_FULL         = 8'd36,
    RSN_LEVEL_FULL       = 8'd37,
    RSN_LEVEL_TOTAL      = 8'd38,
    RSN_STORE_FULL       = 8'd39,
    RSN_STP              = 8'd40,
    RSN_MASS_CANCEL      = 8'd41,
    RSN_DISCONNECT       = 8'd42,
    RSN_SESSION_KILL     = 8'd43,
    RSN_INSTR_KILL       = 8'd44,
    RSN_BAND_BREACH      = 8'd45
  } reason_e;

  // --------------------------------------------------------------------------
  // Sequencer output, session output
  // --------------------------------------------------------------------------

  typedef struct packed {
    gseq_t             gseq;
    logic              is_event;
    session_t          port;     // source port of a message, session of an event
    logic [MsgW-1:0]   payload;  // order_msg_t or event_msg_t
  } seq_item_t;

  typedef struct packed {
    seq_item_t    item;
    reason_e      verdict;      // RSN_NONE when the session stage passed it
    logic         mass_cancel;  // event: cancel every order of item.port
    reason_e      cancel_reason;
    session_cfg_t cfg;          // configuration of item.port
  } book_req_t;

  // --------------------------------------------------------------------------
  // Instruments
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    INSTR_CLOSED     = 3'd0,
    INSTR_PREOPEN    = 3'd1,
    INSTR_CONTINUOUS = 3'd2,
    INSTR_HALTED     = 3'd3,
    INSTR_VOLATILITY = 3'd4
  } instr_state_e;

  typedef struct packed {
    instr_state_e state;
    instr_state_e halted_from;
    price_t       base;           // window base, multiple of 64
    logic [4:0]   tick_shift;     // tick size 2^tick_shift
    qty_t         static_band;    // ticks around ref_price, 0 = off
    qty_t         dynamic_band;   // ticks around last_price, 0 = off
    qty_t         max_qty;        // 0 = no limit
    logic [4:0]   iceberg_shift;  // total <= peak << shift
    price_t       ref_price;
    price_t       last_price;
    logic [7:0]   vi_ticks;       // interruption length in ticks, 0 = 1
    logic [7:0]   vi_count;       // ticks counted in the interruption
  } instr_rec_t;

  // --------------------------------------------------------------------------
  // Book engine structures
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    KIND_PLAIN        = 2'd0,
    KIND_ICEBERG_MAIN = 2'd1,
    KIND_ICEBERG_EXT  = 2'd2,
    KIND_RSVD         = 2'd3
  } order_kind_e;

  // 51-bit order body
  typedef struct packed {
    logic [1:0]  spare;
    order_kind_e kind;
    qty_t        display_qty;
    session_t    session;
    level_id_t   level;
  } order_body_t;

  // Iceberg extension body, which overlays order_body_t. The display
  // quantity's upper bits live in the extension's previous link.
  localparam int unsigned ExtDisplayLowW = 19;
  localparam int unsigned ExtDisplayHighW = 13;

  typedef struct packed {
    logic [ExtDisplayLowW-1:0] display_low;
    qty_t                      hidden_qty;
  } iceberg_ext_t;

  // Iceberg main record and extension links. The extension sits in no level
  // list, so its next link carries the iceberg's level id, and the main
  // record's spare and level fields name the extension instead. A caller
  // passes the whole record, so the other fields are unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic handle_t body_extension(order_body_t body);
    return {body.spare, body.level};
  endfunction

  function automatic order_body_t body_with_extension(order_body_t body, handle_t extension);
    order_body_t result;
    result       = body;
    result.spare = extension[HandleW-1:LevelW];
    result.level = extension[LevelW-1:0];
    return result;
  endfunction

  function automatic level_id_t extension_level(handle_t next);
    return next[LevelW-1:0];
  endfunction

  function automatic handle_t extension_next(level_id_t level);
    return handle_t'(level);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    instr_t instrument;
    side_e  side;
    slot_t  slot;
  } level_key_t;

  // 108-bit level record
  typedef struct packed {
    level_key_t key;
    qty_t       total_qty;
    qty_t       display_qty;
    handle_t    tail;
    handle_t    head;
  } level_rec_t;

  // Order-ID map
  typedef struct packed {
    session_t session;
    clordid_t clordid;
  } map_key_t;

  typedef enum logic [2:0] {
    MAP_LOOKUP        = 3'd0,
    MAP_INSERT        = 3'd1,
    MAP_DELETE_KEY    = 3'd2,
    MAP_DELETE_HANDLE = 3'd3,
    MAP_KICK          = 3'd4
  } map_op_e;

  typedef enum logic [1:0] {
    MAP_OK   = 2'd0,  // hit, inserted, deleted, kicked
    MAP_MISS = 2'd1,
    MAP_DUP  = 2'd2,
    MAP_FULL = 2'd3
  } map_status_e;

  typedef struct packed {
    map_op_e  op;
    map_key_t key;
    handle_t  handle;
  } map_req_t;

  typedef struct packed {
    map_status_e status;
    handle_t     handle;
  } map_rsp_t;

  // Order store
  typedef enum logic [2:0] {
    STORE_READ     = 3'd0,
    STORE_WRITE    = 3'd1,
    STORE_ALLOC    = 3'd2,
    STORE_FREE     = 3'd3,
    STORE_OWN_FIND = 3'd4,
    // Iceberg extension records, which the ownership bitmaps leave out
    STORE_ALLOC_EXT = 3'd5,
    STORE_FREE_EXT  = 3'd6,
    // Body of handle and next link of the handle in prev, for a refresh to the tail
    STORE_WRITE_PAIR = 3'd7
  } store_op_e;

  typedef struct packed {
    store_op_e   op;
    handle_t     handle;
    session_t    session;    // ALLOC, FREE, OWN_FIND
    logic        we_next;
    logic        we_prev;
    logic        we_body;
    handle_t     next;
    handle_t     prev;
    order_body_t body;
  } store_req_t;

  typedef struct packed {
    logic        found;  // ALLOC got a handle, OWN_FIND found an order
    handle_t     handle;
    handle_t     next;
    handle_t     prev;
    order_body_t body;
  } store_rsp_t;

  // Price-level index
  typedef enum logic [2:0] {
    LX_FIND     = 3'd0,
    LX_CREATE   = 3'd1,
    LX_REMOVE   = 3'd2,
    LX_READ     = 3'd3,
    LX_WRITE    = 3'd4,
    LX_RECENTER = 3'd5
  } lx_op_e;

  typedef struct packed {
    lx_op_e     op;
    level_key_t key;       // FIND, CREATE, REMOVE, RECENTER (instrument)
    level_id_t  level;     // REMOVE, READ, WRITE
    level_rec_t rec;       // CREATE (initial record), WRITE
    price_t     new_base;  // RECENTER
    price_t     old_base;  // RECENTER
  } lx_req_t;

  typedef struct packed {
    logic       ok;     // FIND hit, CREATE done, RECENTER allowed
    logic       full;   // CREATE found no level or directory room
    level_id_t  level;
    level_rec_t rec;    // READ
  } lx_rsp_t;

  // Where a level sits in the level directory, as a walk's lookup found it
  typedef struct packed {
    logic       valid;  // in a table, not in the stash
    logic       upper;  // in table 1
    logic [1:0] way;
  } lx_loc_t;

  // Requests in flight on the book engine's store and level-index channels.
  // The level index queues removes, so more of its requests can be outstanding.
  localparam int unsigned StoreChanDepth = 8;
  localparam int unsigned LxChanDepth = 32;

  // Engines of the book engine's order path, as they index its channel and
  // output requests. Among themselves they win the shared ports in this order.
  localparam int unsigned PathSweep = 0;
  localparam int unsigned PathUnlink = 1;
  localparam int unsigned PathRest = 2;
  localparam int unsigned PathOrder = 3;
  localparam int unsigned PathReplace = 4;
  localparam int unsigned PathEngines = 5;

  // Level stream: two walks, each giving the levels of one (instrument, side)
  // in price order, best first unless reversed
  localparam int unsigned NumWalks = 2;

  typedef struct packed {
    instr_t instrument;
    side_e  side;
    logic   reverse;     // worst first
    logic   from_valid;  // start at from_slot instead of the window's end
    slot_t  from_slot;   // first slot, inclusive
    price_t base;        // window base, orders the slots by price
  } walk_req_t;

  typedef struct packed {
    logic       last;   // past the end of the window, no level
    slot_t      slot;
    price_t     price;
    level_id_t  level;
    level_rec_t rec;
  } walk_level_t;

  // Sweep engine request and result
  typedef struct packed {
    logic        uncross;     // both sides resting, every fill at limit
    logic        market;      // no price limit
    logic        fok;         // read-only pass first, all or nothing
    side_e       side;        // aggressor side, buy in the uncross
    price_t      limit;       // limit price, or the uncross price
    qty_t        quantity;    // aggressor's open quantity
    logic [7:0]  stp_group;   // 0 = no STP
    stp_action_e stp_action;
    logic        band_on;     // dynamic band in force
    price_t      band_ref;    // last trade price latched at message start
    qty_t        band;        // dynamic band in ticks
  } sweep_req_t;

  typedef enum logic [2:0] {
    SWEEP_FILLED   = 3'd0,  // quantity used up
    SWEEP_NO_CROSS = 3'd1,  // no crossing level left, the remainder may rest
    SWEEP_BREACH   = 3'd2,  // stopped by the dynamic band
    SWEEP_STP      = 3'd3,  // stopped by STP, the remainder is cancelled
    SWEEP_FOK_KILL = 3'd4   // the pass found too little, nothing was done
  } sweep_end_e;

  typedef struct packed {
    sweep_end_e  end_cause;
    qty_t        remaining;
    logic        filled;      // at least one fill
    price_t      last_fill;
    logic [45:0] volume;      // quantity filled, for the auction message
  } sweep_rsp_t;

  // --------------------------------------------------------------------------
  // Outcome records (book engine to report generator)
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    OC_INPUT     = 4'd0,
    OC_ACCEPTED  = 4'd1,
    OC_REJECTED  = 4'd2,
    OC_FILL      = 4'd3,
    OC_CANCELLED = 4'd4,
    OC_REPLACED  = 4'd5,
    OC_MASS_DONE = 4'd6,
    OC_SESSION   = 4'd7,
    OC_STATE     = 4'd8,
    OC_AUCTION   = 4'd9,
    OC_SNAPSHOT  = 4'd10,
    OC_LEVEL     = 4'd11
  } outcome_kind_e;

  typedef enum logic [1:0] {
    SNAP_NONE  = 2'd0,
    SNAP_BEGIN = 2'd1,
    SNAP_LEVEL = 2'd2,
    SNAP_END   = 2'd3
  } snap_part_e;

  // How a fill's trade record ends, as the engine knows it when the fill
  // goes out
  typedef enum logic [1:0] {
    FILL_END_OPEN = 2'd0,  // not known: the next outcome shows whether a cancel folds in
    FILL_END_SEND = 2'd1,  // no cancel folds into this record
    FILL_END_FOLD = 2'd2   // the aggressor's remainder cancel comes next and folds in,
                           // with the reason the fill carries
  } fill_end_e;

  typedef struct packed {
    outcome_kind_e kind;
    snap_part_e    snap_part;       // OC_SNAPSHOT
    logic          uncross;         // OC_FILL of the auction uncross
    fill_end_e     fill_end;        // OC_FILL
    reason_e       reason;          // for OC_FILL, the reason of a folded cancel
    logic          last;            // last outcome of this sequenced item
    session_t      session;         // owner, aggressor for a fill
    msg_instr_t    instrument;
    side_e         side;            // side of that order
    clordid_t      clordid;
    logic          handle_valid;
    handle_t       handle;
    price_t        price;
    qty_t          quantity;
    qty_t          leaves;
    session_t      passive_session;  // fill
    handle_t       passive_handle;
    qty_t          passive_leaves;
    logic          md_valid;        // level update attached
    side_e         md_side;
    price_t        md_price;
    qty_t          md_qty;          // displayed quantity after, 0 = gone
    seq_item_t     item;            // OC_INPUT, OC_SESSION
  } outcome_t;

  // --------------------------------------------------------------------------
  // Output records
  // --------------------------------------------------------------------------

  typedef enum logic [7:0] {
    RPT_NONE         = 8'h00,
    RPT_ACCEPTED     = 8'h01,
    RPT_REJECTED     = 8'h02,
    RPT_FILL         = 8'h03,
    RPT_FILL_SELF    = 8'h04,
    RPT_CANCELLED    = 8'h05,
    RPT_REPLACED     = 8'h06,
    RPT_MASS_DONE    = 8'h07,
    RPT_SESSION      = 8'h08,
    RPT_DISCONNECTED = 8'h09,
    JNL_TRADE        = 8'h20,
    JNL_INPUT_MSG    = 8'h21,
    JNL_INPUT_EVENT  = 8'h22,
    JNL_STATE        = 8'h23
  } record_type_e;

  // 32-byte execution report, also the 4-beat journal record
  typedef struct packed {
    logic [31:0]  match_or_leaves2;  // beat 3 [63:32]
    qty_t         leaves;            // beat 3 [31:0]
    qty_t         quantity;          // beat 2 [63:32]
    price_t       price;             // beat 2 [31:0]
    logic [12:0]  reserved1;         // beat 1 [63:51]
    logic [2:0]   other_session;     // beat 1 [50:48]
    logic [15:0]  handle;            // beat 1 [47:32]
    clordid_t     clordid;           // beat 1 [31:0]
    logic [2:0]   reserved0;         // beat 0 [63:61]
    session_t     session;           // beat 0 [60:58]
    logic         aggressor;         // beat 0 [57]
    side_e        side;              // beat 0 [56]
    logic [7:0]   instrument;        // beat 0 [55:48]
    reason_e      reason;            // beat 0 [47:40]
    record_type_e rtype;             // beat 0 [39:32]
    logic [31:0]  seq;               // beat 0 [31:0]
  } report_t;

  typedef enum logic [7:0] {
    MD_NONE       = 8'h00,
    MD_LEVEL      = 8'h01,
    MD_TRADE      = 8'h02,
    MD_STATE      = 8'h03,
    MD_AUCTION    = 8'h04,
    MD_SNAP_BEGIN = 8'h05,
    MD_SNAP_LEVEL = 8'h06,
    MD_SNAP_END   = 8'h07
  } md_type_e;

  // 16-byte market data message
  typedef struct packed {
    qty_t        quantity;    // beat 1 [63:32]
    price_t      price;       // beat 1 [31:0]
    logic [14:0] reserved;    // beat 0 [63:49]
    side_e       side;        // beat 0 [48]
    logic [7:0]  instrument;  // beat 0 [47:40]
    md_type_e    mtype;       // beat 0 [39:32]
    logic [31:0] seq;         // beat 0 [31:0]
  } md_msg_t;

  // Market data message as queued, without its sequence number and the
  // bits that are always zero
  typedef struct packed {
    qty_t       quantity;
    price_t     price;
    side_e      side;
    instr_t     instrument;
    logic [2:0] mcode;  // md_type_e
  } md_entry_t;

  // Journal positions are record numbers modulo 2^JnlPosW, compared as a
  // signed difference. Far fewer than 2^(JnlPosW-1) records are ever in
  // flight between the report stage and the journal port.
  localparam int unsigned JnlPosW = 8;
  typedef logic [JnlPosW-1:0] jnl_pos_t;

  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Only the low bits of the price pick the slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t price_slot(price_t price);
    return slot_t'(price[SlotW-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A remainder cancel that the book decides when it tries to rest the
  // remainder comes after the last trade record has gone out, so it keeps a
  // record of its own.
  function automatic logic rest_refusal(reason_e reason);
    return reason inside {RSN_MAP_FULL, RSN_LEVEL_FULL, RSN_LEVEL_TOTAL};
  endfunction

endpackage
