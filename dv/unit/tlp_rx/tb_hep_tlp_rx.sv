// =============================================================================
// tb_hep_tlp_rx.sv : ingress routing, UR completions, errors and credits
// =============================================================================

module tb_hep_tlp_rx;
  import hep_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LATENCY_LIMIT = 100;

  int unsigned                  stimulus_cycles;
  int unsigned                  gap_pct;
  int unsigned                  ur_ready_pct;
  int unsigned                  server_delay_max;
  int unsigned                  malformed_pct;
  int unsigned                  phase_cycles;
  bit                           poison_directed;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic        [    DATA_W-1:0] rx_data;
  logic                         rx_sop;
  logic                         rx_eop;
  logic        [DW_INDEX_W-1:0] rx_eop_dw;
  logic                         rx_valid;
  logic                         np_credit_return;
  logic                         cfg_req_valid;
  cfg_req_t                     cfg_req;
  logic                         mmio_req_valid;
  mem_req_t                     mmio_req;
  logic                         cpl_valid;
  tlp_beat_t                    cpl_beat;
  cpl_hdr_t                     cpl_hdr;
  bar_map_t                     bar_map;
  logic                         cfg_np_done;
  logic                         mmio_np_done;
  logic                         err_valid;
  err_event_t                   err;
  func_ctrl_t                   func_ctrl;
  logic                         ur_valid;
  egress_req_t                  ur_req;
  logic                         ur_ready;

  always #2 clk = ~clk;

  hep_tlp_rx dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pcie_rx_data         (rx_data),
    .pcie_rx_sop          (rx_sop),
    .pcie_rx_eop          (rx_eop),
    .pcie_rx_eop_dw       (rx_eop_dw),
    .pcie_rx_valid        (rx_valid),
    .pcie_np_credit_return(np_credit_return),
    .tlprx_cfg_req_valid  (cfg_req_valid),
    .tlprx_cfg_req        (cfg_req),
    .tlprx_mmio_req_valid (mmio_req_valid),
    .tlprx_mmio_req       (mmio_req),
    .tlprx_cpl_valid      (cpl_valid),
    .tlprx_cpl_beat       (cpl_beat),
    .tlprx_cpl_hdr        (cpl_hdr),
    .cfg_tlprx_bar_map    (bar_map),
    .cfg_tlprx_np_done    (cfg_np_done),
    .mmio_tlprx_np_done   (mmio_np_done),
    .tlprx_cfg_err_valid  (err_valid),
    .tlprx_cfg_err        (err),
    .cfg_func_ctrl        (func_ctrl),
    .tlprx_tlptx_req_valid(ur_valid),
    .tlprx_tlptx_req      (ur_req),
    .tlptx_tlprx_req_ready(ur_ready)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // ===========================================================================
  // One received TLP
  // ===========================================================================

  typedef enum int {
    T_MRD,
    T_MWR,
    T_CFGRD0,
    T_CFGWR0,
    T_CFGRD1,
    T_CFGWR1,
    T_CPL,
    T_CPLD,
    T_MSG,
    T_MSGD,
    T_IORD,
    T_IOWR,
    T_MRDLK,
    T_ATOMIC,
    T_RESERVED,
    T_CPLLK
  } tlp_pick_e;

  typedef enum int {
    TARGET_PF,
    TARGET_VF,
    TARGET_MISS
  } target_e;

  class rx_tlp;
    rand tlp_pick_e          pick;
    rand target_e            target;
    rand int unsigned        length_class;
    int unsigned             length;
    rand bit                 wide;
    rand bit                 poisoned;
    rand bit                 mangle;
    rand int                 length_error;
    rand logic        [15:0] requester_id;
    rand logic        [ 7:0] tag;
    rand logic        [ 2:0] tc;
    rand logic        [ 2:0] attr;
    rand logic        [ 3:0] first_be;
    rand logic        [ 3:0] last_be;
    rand int unsigned        vf_pick;
    rand logic        [19:0] bar_offset;
    rand logic        [63:0] miss_addr;
    rand logic        [ 7:0] cfg_function;
    rand logic        [ 7:0] cfg_bus;
    rand logic        [ 9:0] cfg_dword;
    rand logic        [ 2:0] cpl_status;
    rand logic        [11:0] cpl_byte_count;
    rand logic        [ 6:0] cpl_lower_addr;
    int unsigned             mangle_pct;

    logic             [63:0] addr;
    logic             [ 7:0] fmt_type;
    bit                      four_dw;
    bit                      has_data;
    int unsigned             data_dwords;
    logic             [31:0] dwords         [$];

    constraint c_pick {
      pick dist {
        T_MRD      := 25,
        T_MWR      := 25,
        T_CFGRD0   := 8,
        T_CFGWR0   := 8,
        T_CFGRD1   := 2,
        T_CFGWR1   := 2,
        T_CPL      := 5,
        T_CPLD     := 12,
        T_MSG      := 2,
        T_MSGD     := 2,
        T_IORD     := 1,
        T_IOWR     := 1,
        T_MRDLK    := 1,
        T_ATOMIC   := 1,
        T_RESERVED := 2,
        T_CPLLK    := 1
      };
    }
    constraint c_target {
      target dist {
        TARGET_PF   := 40,
        TARGET_VF   := 40,
        TARGET_MISS := 20
      };
    }
    constraint c_length_class {
      length_class dist {
        0 := 40,
        1 := 30,
        2 := 10,
        3 := 15,
        4 := 5
      };
    }
    constraint c_mangle {
      mangle dist {
        1'b1 := mangle_pct,
        1'b0 := 100 - mangle_pct
      };
      length_error inside {[-20 : -1], [1 : 20]};
    }
    constraint c_poison {
      poisoned dist {
        1'b1 := 5,
        1'b0 := 95
      };
    }
    constraint c_cfg {
      cfg_function dist {
        [ 0 :  64] :/ 90,
        [65 : 255] :/ 10
      };
    }

    // Lengths and byte enables are set here rather than in constraints, so
    // that every solver gives the same mix. Byte enables follow the rules of
    // the base specification for a request of that length.
    function void post_randomize();
      case (length_class)
        0:       length = 1;
        1:       length = 2;
        2:       length = $urandom_range(3, 4);
        3:       length = $urandom_range(5, 64);
        default: length = $urandom_range(65, 1024);
      endcase
      if (pick inside {T_CFGRD0, T_CFGWR0, T_CFGRD1, T_CFGWR1, T_IORD, T_IOWR}) begin
        length = ($urandom_range(0, 19) == 0) ? 2 : 1;
      end
      if (pick == T_CPLD) length = 1 + length % 64;
      if (pick == T_ATOMIC) length = 1 + length % 8;
      if (pick == T_MSGD) length = 1 + length % 16;
      if (length == 1) begin
        last_be = 4'h0;
      end else begin
        if (first_be == 4'h0) first_be = 4'h8;
        if (last_be == 4'h0) last_be = 4'h1;
      end
    endfunction
  endclass

  // ===========================================================================
  // Environment state
  // ===========================================================================

  cfg_req_t           exp_cfg          [ $];
  mem_req_t           exp_mmio         [ $];
  egress_req_t        exp_ur           [ $];
  err_event_t         exp_err          [ $];
  bit                 exp_err_np       [ $];
  tlp_beat_t          exp_cpl          [ $];
  cpl_hdr_t           exp_cpl_hdr      [ $];
  int unsigned        exp_cycle_cfg    [ $];
  int unsigned        exp_cycle_mmio   [ $];
  int unsigned        exp_cycle_err    [ $];

  logic        [31:0] beat_queue       [ $];
  bit                 beat_sop         [ $];

  int unsigned        cycle;
  int unsigned        np_credits;
  int unsigned        np_sent;
  int unsigned        credits_returned;
  int unsigned        credits_owed;
  int unsigned        cfg_done_delay   [ $];
  int unsigned        mmio_done_delay  [ $];
  int unsigned        tlps_sent;
  int unsigned        pick_count       [16];
  int unsigned        outcome_cfg;
  int unsigned        outcome_mmio;
  int unsigned        outcome_ur;
  int unsigned        outcome_err;
  int unsigned        outcome_cpl;
  int unsigned        malformed_sent;
  int unsigned        back_to_back;
  bit                 last_beat_valid;

  // Beats waiting to go out on the RX stream
  tlp_beat_t          pending_beats    [ $];

  // Directed TLPs and the error kind that each must log
  rx_tlp              directed         [ $];
  err_kind_e          directed_want    [ $];
  int unsigned        directed_sent;

  // ===========================================================================
  // Header construction, from the byte layouts of the base specification
  // ===========================================================================

  // Header byte n of the specification is stream byte n
  function automatic void put_header(ref logic [31:0] dws[$], input byte unsigned bytes[16],
                                     input int header_dwords);
    for (int d = 0; d < header_dwords; d++) begin
      dws.push_back({bytes[4*d+3], bytes[4*d+2], bytes[4*d+1], bytes[4*d]});
    end
  endfunction

  function automatic int unsigned enabled_bytes(int unsigned length, logic [3:0] first,
                                                logic [3:0] last);
    int unsigned lo;
    int unsigned hi;
    bit          found;
    // A zero first BE on a 1 DW request counts one byte, as in the base specification
    if (length == 1) begin
      if (first == 0) return 1;
      found = 0;
      for (int b = 0; b < 4; b++) begin
        if (first[b]) begin
          if (!found) lo = b;
          hi    = b;
          found = 1;
        end
      end
      return hi - lo + 1;
    end
    lo = 0;
    while (lo < 3 && !first[lo]) lo++;
    hi = 3;
    while (hi > 0 && !last[hi]) hi--;
    return length * 4 - lo - (3 - hi);
  endfunction

  function automatic int unsigned first_enabled(logic [3:0] first);
    for (int b = 0; b < 4; b++) if (first[b]) return b;
    return 3;
  endfunction

  // ===========================================================================
  // Build one TLP and its expected outcome
  // ===========================================================================

  function automatic bit function_open(int unsigned f);
    return func_ctrl.enable[f] && func_ctrl.memory_enable[f] && !func_ctrl.quiesce_req[f] &&
           !func_ctrl.reset_req[f];
  endfunction

  function automatic void build(rx_tlp t);
    byte unsigned         hb             [16];
    int unsigned          header_dwords;
    int unsigned          stream_dwords;
    bit                   non_posted;
    bit                   malformed;
    bit                   memory;
    bit                   posted_write;
    int unsigned          target_func;
    bit                   bar_hit;
    bit                   pf_hit;
    logic         [ 63:0] vf_base;
    int unsigned          payload_dwords;
    logic         [ 31:0] payload        [ $];
    err_event_t           e;
    bit                   want_ur;
    err_kind_e            want_err;
    logic         [127:0] header_log;

    // Address of a memory request
    vf_base = {bar_map.vf_bar0, 13'd0};
    case (t.target)
      TARGET_PF: t.addr = {bar_map.pf_bar0, t.bar_offset[19:2], 2'b00};
      TARGET_VF: t.addr = vf_base + 64'(t.vf_pick) * 64'd8192 + 64'(t.bar_offset[12:2]) * 4;
      default: begin
        t.addr = {t.miss_addr[63:2], 2'b00};
        if (t.miss_addr[0]) t.addr[63:32] = '0;
      end
    endcase
    if (t.pick inside {T_IORD, T_IOWR}) t.addr[63:32] = '0;
    t.four_dw = t.wide || (t.addr[63:32] != 0);

    case (t.pick)
      T_MRD:    t.fmt_type = t.four_dw ? 8'h20 : 8'h00;
      T_MWR:    t.fmt_type = t.four_dw ? 8'h60 : 8'h40;
      T_CFGRD0: t.fmt_type = 8'h04;
      T_CFGWR0: t.fmt_type = 8'h44;
      T_CFGRD1: t.fmt_type = 8'h05;
      T_CFGWR1: t.fmt_type = 8'h45;
      T_CPL:    t.fmt_type = 8'h0a;
      T_CPLD:   t.fmt_type = 8'h4a;
      T_MSG:    t.fmt_type = 8'h30 | 8'($urandom_range(0, 5));
      T_MSGD:   t.fmt_type = 8'h70 | 8'($urandom_range(0, 5));
      T_IORD:   t.fmt_type = 8'h02;
      T_IOWR:   t.fmt_type = 8'h42;
      T_MRDLK:  t.fmt_type = t.four_dw ? 8'h21 : 8'h01;
      T_ATOMIC: t.fmt_type = (t.four_dw ? 8'h60 : 8'h40) | 8'($urandom_range(12, 14));
      T_CPLLK:  t.fmt_type = 8'h0b;
      default: begin
        // Reserved types, or a TLP prefix
        case ($urandom_range(
          0, 3
        ))
          0:       t.fmt_type = 8'h08;
          1:       t.fmt_type = 8'h1b;
          2:       t.fmt_type = 8'h80 | 8'($urandom_range(0, 31));
          default: t.fmt_type = 8'h0f;
        endcase
      end
    endcase
    if (t.pick inside {T_MSG, T_MSGD}) t.four_dw = 1'b1;
    if (t.pick inside {T_CFGRD0, T_CFGWR0, T_CFGRD1, T_CFGWR1, T_IORD, T_IOWR, T_CPL, T_CPLD,
                       T_CPLLK}) begin
      t.four_dw = 1'b0;
    end
    if (t.pick == T_RESERVED) t.four_dw = t.fmt_type[5];
    t.has_data    = t.fmt_type[6];
    header_dwords = t.four_dw ? 4 : 3;
    if (t.pick == T_CPL) t.length = $urandom_range(0, 3);
    payload_dwords = t.has_data ? t.length : 0;

    // Header bytes
    foreach (hb[i]) hb[i] = 0;
    hb[0] = t.fmt_type;
    hb[1] = {1'b0, t.tc, 1'b0, t.attr[2], 2'b00};
    hb[2] = {1'b0, t.poisoned, t.attr[1:0], 2'b00, 2'(t.length >> 8)};
    hb[3] = 8'(t.length);
    if (t.pick inside {T_CPL, T_CPLD, T_CPLLK}) begin
      hb[4]  = 8'($urandom);
      hb[5]  = 8'($urandom);
      hb[6]  = {t.cpl_status, 1'b0, t.cpl_byte_count[11:8]};
      hb[7]  = t.cpl_byte_count[7:0];
      hb[8]  = t.requester_id[15:8];
      hb[9]  = t.requester_id[7:0];
      hb[10] = t.tag;
      hb[11] = {1'b0, t.cpl_lower_addr};
    end else begin
      hb[4] = t.requester_id[15:8];
      hb[5] = t.requester_id[7:0];
      hb[6] = t.tag;
      hb[7] = {t.last_be, t.first_be};
      if (t.pick inside {T_CFGRD0, T_CFGWR0, T_CFGRD1, T_CFGWR1}) begin
        hb[8]  = t.cfg_bus;
        hb[9]  = t.cfg_function;
        hb[10] = {4'd0, t.cfg_dword[9:6]};
        hb[11] = {t.cfg_dword[5:0], 2'b00};
      end else if (t.four_dw) begin
        hb[8]  = t.addr[63:56];
        hb[9]  = t.addr[55:48];
        hb[10] = t.addr[47:40];
        hb[11] = t.addr[39:32];
        hb[12] = t.addr[31:24];
        hb[13] = t.addr[23:16];
        hb[14] = t.addr[15:8];
        hb[15] = t.addr[7:0];
      end else begin
        hb[8]  = t.addr[31:24];
        hb[9]  = t.addr[23:16];
        hb[10] = t.addr[15:8];
        hb[11] = t.addr[7:0];
      end
    end
    t.dwords.delete();
    put_header(t.dwords, hb, header_dwords);

    // Payload, with the stream length wrong for a malformed TLP
    for (int d = 0; d < payload_dwords; d++) payload.push_back($urandom);
    stream_dwords = payload_dwords;
    if (t.has_data && t.length == 0) stream_dwords = 1024;
    if (t.mangle) begin
      if (t.length_error < 0 && stream_dwords < -t.length_error) begin
        stream_dwords = stream_dwords + 5;
      end else begin
        stream_dwords = stream_dwords + t.length_error;
      end
    end
    for (int d = 0; d < stream_dwords; d++) begin
      t.dwords.push_back(d < payload.size() ? payload[d] : $urandom);
    end

    // Expected outcome, from the interface specification
    non_posted = t.pick inside {T_MRD, T_CFGRD0, T_CFGWR0, T_CFGRD1, T_CFGWR1, T_IORD, T_IOWR,
                                T_MRDLK, T_ATOMIC};
    malformed  = (t.pick == T_RESERVED) || (stream_dwords != (t.has_data ? (t.length == 0 ? 1024 : t.length) : 0));
    if ((t.pick == T_MWR || t.pick == T_CPLD) && (t.length == 0 || t.length > 64)) malformed = 1;
    if ((t.pick inside {T_CFGRD0, T_CFGWR0}) && t.length != 1) malformed = 1;
    memory       = t.pick inside {T_MRD, T_MWR};
    posted_write = (t.pick == T_MWR);

    pf_hit       = (t.addr[63:20] == bar_map.pf_bar0);
    bar_hit      = pf_hit;
    target_func  = 0;
    if (!pf_hit && t.addr >= vf_base && t.addr < vf_base + 64'(bar_map.num_vfs) * 64'd8192) begin
      bar_hit     = 1;
      target_func = int'((t.addr - vf_base) / 8192) + 1;
    end
    if (t.pick inside {T_CFGRD0, T_CFGWR0}) begin
      target_func = (t.cfg_function <= NUM_VF) ? t.cfg_function : 0;
    end

    header_log = {t.four_dw ? t.dwords[3] : 32'd0, t.dwords[2], t.dwords[1], t.dwords[0]};
    e.header   = header_log;
    e.func     = 7'(target_func);
    want_ur    = 0;
    want_err   = ERR_NONE;

    if (malformed) begin
      want_err = ERR_MALFORMED;
      e.func   = 0;
      malformed_sent++;
    end else begin
      case (t.pick)
        T_MRD, T_MWR: begin
          bit served;
          served = bar_hit && function_open(target_func) &&
            (t.length == 1 || (t.length == 2 && !t.addr[2]));
          // Unsupported request takes precedence over poisoned TLP received
          if (served && posted_write && t.poisoned) begin
            want_err = ERR_POISONED;
          end else if (served) begin
            mem_req_t m;
            m.write     = posted_write;
            m.func      = 7'(target_func);
            m.vf_bar    = !pf_hit;
            m.offset    = pf_hit ? t.addr[19:0] : 20'((t.addr - vf_base) % 8192);
            m.length_dw = 2'(t.length);
            if (t.length == 2) begin
              m.byte_enable = {t.last_be, t.first_be};
              m.wdata       = {payload[1], payload[0]};
            end else if (t.addr[2]) begin
              m.byte_enable = {t.first_be, 4'h0};
              m.wdata       = {posted_write ? payload[0] : 32'd0, 32'd0};
            end else begin
              m.byte_enable = {4'h0, t.first_be};
              m.wdata       = {32'd0, posted_write ? payload[0] : 32'd0};
            end
            if (!posted_write) m.wdata = '0;
            m.info = '{requester_id: t.requester_id, tag: t.tag, tc: t.tc, attr: t.attr};
            exp_mmio.push_back(m);
            exp_cycle_mmio.push_back(cycle);
            outcome_mmio++;
          end else begin
            want_err = ERR_UNSUPPORTED;
            want_ur  = !posted_write;
          end
        end
        T_CFGRD0, T_CFGWR0: begin
          bit exists;
          exists = (t.cfg_function <= NUM_VF) && func_ctrl.enable[t.cfg_function];
          if (!exists) begin
            want_err = ERR_UNSUPPORTED;
            want_ur  = 1;
          end else if (t.pick == T_CFGWR0 && t.poisoned) begin
            want_err = ERR_POISONED;
            want_ur  = 1;
          end else begin
            cfg_req_t c;
            c.write       = (t.pick == T_CFGWR0);
            c.func        = 7'(t.cfg_function);
            c.bus         = t.cfg_bus;
            c.dword       = t.cfg_dword;
            c.byte_enable = t.first_be;
            c.wdata       = payload.size() > 0 ? payload[0] : 32'd0;
            c.info        = '{requester_id: t.requester_id, tag: t.tag, tc: t.tc, attr: t.attr};
            exp_cfg.push_back(c);
            exp_cycle_cfg.push_back(cycle);
            outcome_cfg++;
          end
        end
        T_CFGRD1, T_CFGWR1, T_IORD, T_IOWR, T_MRDLK, T_ATOMIC: begin
          want_err = ERR_UNSUPPORTED;
          want_ur  = 1;
          e.func   = 0;
        end
        T_CPLLK: begin
          want_err = ERR_UNEXPECTED_CPL;
          e.func   = 0;
        end
        T_CPL, T_CPLD: begin
          cpl_hdr_t h;
          h.tag          = t.tag;
          h.status       = cpl_status_e'(t.cpl_status);
          h.poisoned     = t.poisoned && t.has_data;
          h.byte_count   = t.cpl_byte_count;
          h.lower_addr   = t.cpl_lower_addr;
          h.length_dw    = t.has_data ? 10'(t.length) : 10'd0;
          h.requester_id = t.requester_id;
          for (int b = 0; b * 16 < t.dwords.size(); b++) begin
            tlp_beat_t beat;
            beat = '0;
            for (int d = 0; d < 16 && b * 16 + d < t.dwords.size(); d++) begin
              beat.data[d*32+:32] = t.dwords[b*16+d];
            end
            beat.sop    = (b == 0);
            beat.eop    = ((b + 1) * 16 >= t.dwords.size());
            beat.eop_dw = beat.eop ? 4'((t.dwords.size() - 1) % 16) : 4'd0;
            exp_cpl.push_back(beat);
            exp_cpl_hdr.push_back(h);
          end
          outcome_cpl++;
        end
        default: ;
      endcase
    end

    if (want_err != ERR_NONE) begin
      if (want_err == ERR_MALFORMED) e.func = 0;
      e.kind = want_err;
      exp_err.push_back(e);
      exp_err_np.push_back(non_posted && malformed);
      exp_cycle_err.push_back(cycle);
      outcome_err++;
    end
    if (want_ur) begin
      egress_req_t u;
      u                  = '0;
      u.kind             = EG_CPL;
      u.func             = e.func;
      u.tag              = t.tag;
      u.cpl_requester_id = t.requester_id;
      u.cpl_status       = CPL_UR;
      if (t.pick inside {T_MRD, T_MRDLK}) begin
        u.cpl_byte_count =
          12'(enabled_bytes(t.length == 0 ? 1024 : t.length, t.first_be, t.last_be));
        u.cpl_lower_addr = {t.addr[6:2], 2'(first_enabled(t.first_be))};
      end else begin
        u.cpl_byte_count = 12'd4;
        u.cpl_lower_addr = 7'd0;
      end
      u.cpl_tc   = t.tc;
      u.cpl_attr = t.attr;
      exp_ur.push_back(u);
      outcome_ur++;
    end
    if (non_posted) begin
      np_sent++;
      np_credits--;
    end
  endfunction

  // ===========================================================================
  // Stream the TLP as beats
  // ===========================================================================

  function automatic void queue_beats(rx_tlp t);
    for (int b = 0; b * 16 < t.dwords.size(); b++) begin
      tlp_beat_t beat;
      beat = '0;
      for (int d = 0; d < 16; d++) begin
        beat.data[d*32+:32] = (b * 16 + d < t.dwords.size()) ? t.dwords[b*16+d] : $urandom;
      end
      beat.sop    = (b == 0);
      beat.eop    = ((b + 1) * 16 >= t.dwords.size());
      beat.eop_dw = beat.eop ? 4'((t.dwords.size() - 1) % 16) : 4'd0;
      pending_beats.push_back(beat);
    end
  endfunction

  // The completion stream must carry the same dwords as the stream that came in
  function automatic tlp_beat_t masked(tlp_beat_t beat);
    tlp_beat_t m;
    m = beat;
    if (beat.eop) begin
      for (int d = 0; d < 16; d++) if (d > beat.eop_dw) m.data[d*32+:32] = '0;
    end
    return m;
  endfunction

  // ===========================================================================
  // Sampling at the clock edge
  // ===========================================================================

  function automatic void sample ();
    if (cfg_req_valid) begin
      if (exp_cfg.size() == 0) begin
        check(0, "unexpected configuration request");
      end else begin
        cfg_req_t want;
        cfg_req_t got;
        want = exp_cfg.pop_front();
        void'(exp_cycle_cfg.pop_front());
        got = cfg_req;
        if (!want.write) begin
          got.wdata  = '0;
          want.wdata = '0;
        end
        check(got == want, $sformatf("configuration request %p, want %p", got, want));
        cfg_done_delay.push_back(cycle + $urandom_range(1, server_delay_max));
      end
    end

    if (mmio_req_valid) begin
      if (exp_mmio.size() == 0) begin
        check(0, "unexpected MMIO request");
      end else begin
        mem_req_t want;
        want = exp_mmio.pop_front();
        void'(exp_cycle_mmio.pop_front());
        check(mmio_req == want, $sformatf("MMIO request %p, want %p", mmio_req, want));
        if (!want.write) mmio_done_delay.push_back(cycle + $urandom_range(1, server_delay_max));
      end
    end

    if (err_valid) begin
      if (exp_err.size() == 0) begin
        check(0, $sformatf("unexpected error event %p", err));
      end else begin
        err_event_t want;
        bit         np;
        want = exp_err.pop_front();
        np   = exp_err_np.pop_front();
        void'(exp_cycle_err.pop_front());
        check(err == want, $sformatf(
              "error event %s func %0d header %h, want %s func %0d header %h",
              err.kind.name(),
              err.func,
              err.header,
              want.kind.name(),
              want.func,
              want.header
              ));
        if (np) credits_owed++;
      end
    end

    if (ur_valid && ur_ready) begin
      if (exp_ur.size() == 0) begin
        check(0, "unexpected UR completion");
      end else begin
        egress_req_t want;
        egress_req_t got;
        want          = exp_ur.pop_front();
        got           = ur_req;
        got.addr      = '0;
        got.msg_code  = msg_code_e'(0);
        want.msg_code = msg_code_e'(0);
        check(got == want, $sformatf("UR completion %p, want %p", got, want));
        credits_owed++;
      end
    end

    if (cpl_valid) begin
      if (exp_cpl.size() == 0) begin
        check(0, "unexpected completion beat");
      end else begin
        tlp_beat_t want;
        cpl_hdr_t  want_hdr;
        want     = exp_cpl.pop_front();
        want_hdr = exp_cpl_hdr.pop_front();
        check(masked(cpl_beat) == masked(want), "completion beat differs");
        if (want.sop) begin
          check(cpl_hdr == want_hdr, $sformatf("completion header %p, want %p", cpl_hdr, want_hdr));
        end
      end
    end

    if (cfg_np_done) credits_owed++;
    if (mmio_np_done) credits_owed++;
    if (np_credit_return) begin
      credits_returned++;
      np_credits++;
      check(credits_returned <= credits_owed, $sformatf(
            "credit %0d returned before its completion was taken", credits_returned));
      check(np_credits <= NP_REQ_MAX, "more credits returned than were used");
    end

    // Every routed item appears within a bounded time
    if (exp_cycle_cfg.size() != 0)
      check(cycle - exp_cycle_cfg[0] < LATENCY_LIMIT, "configuration request late");
    if (exp_cycle_mmio.size() != 0)
      check(cycle - exp_cycle_mmio[0] < LATENCY_LIMIT, "MMIO request late");
    if (exp_cycle_err.size() != 0)
      check(cycle - exp_cycle_err[0] < LATENCY_LIMIT, "error event late");
  endfunction

  // ===========================================================================
  // Driving between clock edges
  // ===========================================================================

  function automatic void drive(bit stimulus_on);
    rx_tlp t;

    // Directed TLPs in their order, each checked first against the model
    if (poison_directed) begin
      if (pending_beats.size() == 0 && directed.size() != 0 && np_credits != 0) begin
        int unsigned logged;
        err_kind_e   want;
        t      = directed.pop_front();
        want   = directed_want.pop_front();
        logged = exp_err.size();
        build(t);
        check(exp_err.size() == logged + 1 && exp_err[$].kind == want, $sformatf(
              "directed TLP %0d: the model does not log %s", directed_sent, want.name()));
        queue_beats(t);
        tlps_sent++;
        directed_sent++;
        pick_count[t.pick]++;
      end
    end else if (stimulus_on && pending_beats.size() == 0 && $urandom_range(0, 99) >= gap_pct) begin
      t            = new();
      t.mangle_pct = malformed_pct;
      if (!t.randomize()) check(0, "TLP randomize failed");
      if (np_credits == 0) begin
        while (t.pick inside {T_MRD, T_CFGRD0, T_CFGWR0, T_CFGRD1, T_CFGWR1, T_IORD, T_IOWR,
                              T_MRDLK, T_ATOMIC}) begin
          t.pick = ($urandom_range(0, 1) == 0) ? T_MWR : T_CPLD;
          if (t.pick == T_CPLD && t.length > 64) t.length = 1 + t.length % 64;
        end
      end
      build(t);
      queue_beats(t);
      tlps_sent++;
      pick_count[t.pick]++;
    end

    if (pending_beats.size() != 0) begin
      tlp_beat_t beat;
      beat      = pending_beats.pop_front();
      rx_valid  = 1'b1;
      rx_data   = beat.data;
      rx_sop    = beat.sop;
      rx_eop    = beat.eop;
      rx_eop_dw = beat.eop_dw;
      if (last_beat_valid && beat.sop) back_to_back++;
    end else begin
      rx_valid  = 1'b0;
      rx_data   = {16{$urandom}};
      rx_sop    = 1'($urandom);
      rx_eop    = 1'($urandom);
      rx_eop_dw = 4'($urandom);
    end
    last_beat_valid = rx_valid;

    // Server completions
    cfg_np_done     = 1'b0;
    if (cfg_done_delay.size() != 0 && cfg_done_delay[0] <= cycle) begin
      cfg_np_done = 1'b1;
      void'(cfg_done_delay.pop_front());
    end
    mmio_np_done = 1'b0;
    if (mmio_done_delay.size() != 0 && mmio_done_delay[0] <= cycle) begin
      mmio_np_done = 1'b1;
      void'(mmio_done_delay.pop_front());
    end
    ur_ready = ($urandom_range(0, 99) < ur_ready_pct);
  endfunction

  // New function states and BARs, applied while the pipeline is empty
  function automatic void new_setup();
    logic [63:0] vf_base;
    func_ctrl       = '0;
    func_ctrl.bus   = 8'($urandom);
    bar_map.num_vfs = 7'($urandom_range(0, NUM_VF));
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_ctrl.enable[f]        = (f == 0) || (f <= bar_map.num_vfs && $urandom_range(0, 9) != 0);
      func_ctrl.memory_enable[f] = ($urandom_range(0, 9) != 0);
      func_ctrl.quiesce_req[f]   = ($urandom_range(0, 19) == 0);
      func_ctrl.reset_req[f]     = func_ctrl.quiesce_req[f] && ($urandom_range(0, 1) == 0);
    end
    // BARs below 4 GB half of the time, so 3 DW requests hit them
    if ($urandom_range(0, 1) == 0) begin
      bar_map.pf_bar0 = 44'($urandom_range(1, 4095));
      vf_base         = {32'd0, 32'($urandom_range(1, 'h7fff)) << 16};
    end else begin
      bar_map.pf_bar0 = {12'($urandom_range(1, 4095)), 32'($urandom)};
      vf_base         = {16'($urandom_range(1, 'hfffe)), 16'($urandom), 32'($urandom)} & ~64'h1fff;
    end
    bar_map.vf_bar0 = vf_base[63:13];
    // Keep the PF BAR out of the VF aperture
    if ({bar_map.pf_bar0, 20'd0} + 64'h100000 > vf_base &&
        {bar_map.pf_bar0, 20'd0} < vf_base + 64'(NUM_VF + 2) * 8192) begin
      bar_map.pf_bar0 = bar_map.pf_bar0 + 44'd1024;
    end
  endfunction

  // ===========================================================================
  // Poisoned requests that are also unsupported
  // ===========================================================================

  // PF open, VF 1 open, VF 2 with memory space disabled, VF 3 in reset, VF 4
  // open, and no function from 5 up
  function automatic void poison_setup();
    func_ctrl       = '0;
    func_ctrl.bus   = 8'h5a;
    bar_map.num_vfs = 7'd4;
    for (int f = 0; f <= 4; f++) begin
      func_ctrl.enable[f]        = 1'b1;
      func_ctrl.memory_enable[f] = (f != 2);
    end
    func_ctrl.quiesce_req[3] = 1'b1;
    func_ctrl.reset_req[3]   = 1'b1;
    bar_map.pf_bar0          = 44'h100;
    bar_map.vf_bar0          = 51'h4_0000;
  endfunction

  function automatic void add_poisoned(tlp_pick_e pick, target_e target, int unsigned vf_pick,
                                       logic [19:0] offset, int unsigned length,
                                       logic [7:0] cfg_function, bit mangle, err_kind_e want);
    rx_tlp t;
    t            = new();
    t.mangle_pct = 0;
    if (!t.randomize()) check(0, "TLP randomize failed");
    t.pick         = pick;
    t.target       = target;
    t.vf_pick      = vf_pick;
    t.bar_offset   = offset;
    t.miss_addr    = {bar_map.pf_bar0, 20'd0} + 64'h20_0000 + 64'(offset);
    t.wide         = 1'b0;
    t.length       = length;
    t.first_be     = 4'hf;
    t.last_be      = (length == 1) ? 4'h0 : 4'hf;
    t.cfg_function = cfg_function;
    t.poisoned     = 1'b1;
    t.mangle       = mangle;
    t.length_error = 1;
    directed.push_back(t);
    directed_want.push_back(want);
  endfunction

  function automatic void poison_list();
    // Unsupported requests: no BAR, memory space disabled, in reset, beyond
    // NumVFs, too long, crossing a qword, no such function
    add_poisoned(T_MWR, TARGET_MISS, 0, 20'h0, 1, 8'd0, 0, ERR_UNSUPPORTED);
    add_poisoned(T_MWR, TARGET_VF, 1, 20'h100, 1, 8'd0, 0, ERR_UNSUPPORTED);
    add_poisoned(T_MWR, TARGET_VF, 2, 20'h100, 1, 8'd0, 0, ERR_UNSUPPORTED);
    add_poisoned(T_MWR, TARGET_VF, 4, 20'h100, 1, 8'd0, 0, ERR_UNSUPPORTED);
    add_poisoned(T_MWR, TARGET_PF, 0, 20'h100, 3, 8'd0, 0, ERR_UNSUPPORTED);
    add_poisoned(T_MWR, TARGET_PF, 0, 20'h104, 2, 8'd0, 0, ERR_UNSUPPORTED);
    add_poisoned(T_CFGWR0, TARGET_PF, 0, 20'h0, 1, 8'd10, 0, ERR_UNSUPPORTED);
    add_poisoned(T_CFGWR0, TARGET_PF, 0, 20'h0, 1, 8'd200, 0, ERR_UNSUPPORTED);

    // Served requests stay poisoned, in reset included for configuration
    add_poisoned(T_MWR, TARGET_PF, 0, 20'h100, 1, 8'd0, 0, ERR_POISONED);
    add_poisoned(T_MWR, TARGET_VF, 0, 20'h100, 2, 8'd0, 0, ERR_POISONED);
    add_poisoned(T_MWR, TARGET_VF, 3, 20'h100, 1, 8'd0, 0, ERR_POISONED);
    add_poisoned(T_CFGWR0, TARGET_PF, 0, 20'h0, 1, 8'd1, 0, ERR_POISONED);
    add_poisoned(T_CFGWR0, TARGET_PF, 0, 20'h0, 1, 8'd3, 0, ERR_POISONED);

    // Malformed comes first
    add_poisoned(T_MWR, TARGET_MISS, 0, 20'h0, 1, 8'd0, 1, ERR_MALFORMED);
    add_poisoned(T_CFGWR0, TARGET_PF, 0, 20'h0, 1, 8'd10, 1, ERR_MALFORMED);
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    bit idle;
    if (!$value$plusargs("CYCLES=%d", stimulus_cycles)) stimulus_cycles = 20000;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("UR_READY_PCT=%d", ur_ready_pct)) ur_ready_pct = 70;
    if (!$value$plusargs("SERVER_DELAY=%d", server_delay_max)) server_delay_max = 12;
    if (!$value$plusargs("MALFORMED_PCT=%d", malformed_pct)) malformed_pct = 8;
    if (!$value$plusargs("PHASE=%d", phase_cycles)) phase_cycles = 2000;
    poison_directed = $test$plusargs("POISON_DIRECTED");

    errors           = 0;
    checks           = 0;
    np_credits       = NP_REQ_MAX;
    np_sent          = 0;
    credits_returned = 0;
    credits_owed     = 0;
    last_beat_valid  = 0;
    cfg_np_done      = 1'b0;
    mmio_np_done     = 1'b0;
    ur_ready         = 1'b0;
    rx_valid         = 1'b0;
    rx_data          = '0;
    rx_sop           = 1'b0;
    rx_eop           = 1'b0;
    rx_eop_dw        = '0;
    bar_map          = '0;
    directed_sent    = 0;
    new_setup();
    if (poison_directed) begin
      poison_setup();
      poison_list();
    end

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      bit stimulus_on;
      stimulus_on = (cycle < stimulus_cycles) && ((cycle % phase_cycles) < phase_cycles - 100);
      if (cycle % phase_cycles == 0 && cycle != 0 && !poison_directed) new_setup();
      drive(stimulus_on);
      @(posedge clk);
      sample ();
      @(negedge clk);
      idle = (cycle >= stimulus_cycles) && pending_beats.size() == 0 && exp_cfg.size() == 0 &&
             exp_mmio.size() == 0 && exp_ur.size() == 0 && exp_err.size() == 0 &&
             exp_cpl.size() == 0 && cfg_done_delay.size() == 0 && mmio_done_delay.size() == 0 &&
             credits_returned == np_sent;
      if (idle) break;
    end

    check(cycle < WATCHDOG_CYCLES, "watchdog: outputs or credits did not drain");
    check(
      exp_cfg.size() == 0 && exp_mmio.size() == 0 && exp_ur.size() == 0 &&
          exp_err.size() == 0 && exp_cpl.size() == 0,
      "expected outputs never appeared");
    check(credits_returned == np_sent, $sformatf(
          "%0d credits returned for %0d non-posted requests", credits_returned, np_sent));
    if (poison_directed) begin
      check(directed.size() == 0 && directed_sent == 15, $sformatf(
            "%0d of 15 directed TLPs sent", directed_sent));
    end else begin
      check(back_to_back > 0, "no back-to-back TLPs were sent");
    end

    $display("TLPs %0d, back-to-back %0d, malformed %0d, non-posted %0d", tlps_sent, back_to_back,
             malformed_sent, np_sent);
    $display("outcomes: cfg %0d, mmio %0d, UR %0d, errors %0d, completions %0d", outcome_cfg,
             outcome_mmio, outcome_ur, outcome_err, outcome_cpl);
    $display("picks %p", pick_count);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
