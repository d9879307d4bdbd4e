// =============================================================================
// tb_cfg_space.sv : configuration space, resets and AER against a model
// =============================================================================

module tb_cfg_space;
  import hep_pkg::*;

  localparam int WATCHDOG_CYCLES = 300000;
  localparam int NP_CREDITS = NP_REQ_MAX;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  logic                        pcie_link_up;
  logic                        pcie_hot_reset;
  logic                        req_valid;
  cfg_req_t                    req;
  bar_map_t                    bar_map;
  logic                        np_done;
  logic                        tlprx_err_valid;
  err_event_t                  tlprx_err;
  logic                        cpl_err_valid;
  err_event_t                  cpl_err;
  logic                        abort_valid;
  logic                        abort_target;
  logic         [  FUNC_W-1:0] abort_func;
  logic         [NUM_FUNC-1:0] outstanding;
  func_ctrl_t                  func_ctrl;
  logic         [NUM_FUNC-1:0] quiesce_ack     [NUM_ACK_UNITS];
  logic         [NUM_FUNC-1:0] reset_ack       [NUM_ACK_UNITS];
  logic                        eg_req_valid;
  egress_req_t                 eg_req;
  logic                        eg_req_ready;
  logic                        eg_req_taken;
  bit                          cpl_block;
  logic                        eg_data_valid;
  egress_data_t                eg_data;
  logic                        eg_data_ready;
  logic                        eg_msg_valid;
  egress_req_t                 eg_msg;
  logic                        eg_msg_ready;

  hep_cfg_space dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pcie_link_up        (pcie_link_up),
    .pcie_hot_reset      (pcie_hot_reset),
    .tlprx_cfg_req_valid (req_valid),
    .tlprx_cfg_req       (req),
    .cfg_tlprx_bar_map   (bar_map),
    .cfg_tlprx_np_done   (np_done),
    .tlprx_cfg_err_valid (tlprx_err_valid),
    .tlprx_cfg_err       (tlprx_err),
    .cpl_cfg_err_valid   (cpl_err_valid),
    .cpl_cfg_err         (cpl_err),
    .cpl_cfg_abort_valid (abort_valid),
    .cpl_cfg_abort_target(abort_target),
    .cpl_cfg_abort_func  (abort_func),
    .cpl_cfg_outstanding (outstanding),
    .cfg_func_ctrl       (func_ctrl),
    .unit_cfg_quiesce_ack(quiesce_ack),
    .unit_cfg_reset_ack  (reset_ack),
    .cfg_tlptx_cpl_valid (eg_req_valid),
    .cfg_tlptx_cpl       (eg_req),
    .tlptx_cfg_cpl_ready (eg_req_taken),
    .cfg_tlptx_cpl_data_valid(eg_data_valid),
    .cfg_tlptx_cpl_data  (eg_data),
    .tlptx_cfg_cpl_data_ready(eg_data_ready),
    .cfg_tlptx_msg_valid (eg_msg_valid),
    .cfg_tlptx_msg       (eg_msg),
    .tlptx_cfg_msg_ready (eg_msg_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;
  longint      cycle;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  // ===========================================================================
  // Register model
  // ===========================================================================

  // Expected layout from the PCI Express Base Specification, the SR-IOV
  // specification and the capability offsets of pci_regs.h
  typedef struct {
    logic [31:0] fixed;
    logic [31:0] rw;
    logic [31:0] w1c;
    logic [31:0] reset;
    bit          sticky;
  } reg_desc_t;

  class cfg_model;
    reg_desc_t         pf_desc[int];
    reg_desc_t         vf_desc[int];
    logic      [ 31:0] value[int];
    bit                vf_enable;
    int                num_vfs;
    logic      [  7:0] bus;
    // AER state outside the generic table
    logic      [  4:0] first_error;
    logic      [127:0] header_log;

    function new();
      add(pf_desc, 'h00, 32'h0100_ABCD, 0, 0, 0, 0);
      add(pf_desc, 'h01, 32'h0010_0000, 32'h0000_0146, 32'hF100_0000, 0, 0);
      add(pf_desc, 'h02, 32'h0200_0001, 0, 0, 0, 0);
      add(pf_desc, 'h04, 32'h0000_0004, 32'hFFF0_0000, 0, 0, 0);
      add(pf_desc, 'h05, 0, 32'hFFFF_FFFF, 0, 0, 0);
      add(pf_desc, 'h0B, 32'h0100_ABCD, 0, 0, 0, 0);
      add(pf_desc, 'h0D, 32'h0000_0040, 0, 0, 0, 0);
      // PCI Express capability at 40h
      add(pf_desc, 'h10, 32'h0002_8010, 0, 0, 0, 0);
      add(pf_desc, 'h11, 32'h1000_8001, 0, 0, 0, 0);
      add(pf_desc, 'h12, 0, 32'h0000_70EF, 32'h000F_0000, 32'h0000_2000, 0);
      add(pf_desc, 'h13, 32'h0040_0104, 0, 0, 0, 0);
      add(pf_desc, 'h14, 0, 0, 0, 0, 0);
      add(pf_desc, 'h19, 0, 0, 0, 0, 0);
      add(pf_desc, 'h1A, 0, 0, 0, 0, 0);
      add(pf_desc, 'h1B, 32'h0000_001E, 0, 0, 0, 0);
      add(pf_desc, 'h1C, 32'h0000_0004, 0, 0, 0, 0);
      // MSI-X at 80h
      add(pf_desc, 'h20, 32'h001F_0011, 32'hC000_0000, 0, 0, 0);
      add(pf_desc, 'h21, 32'h000F_0000, 0, 0, 0, 0);
      add(pf_desc, 'h22, 32'h000F_8000, 0, 0, 0, 0);
      // AER at 100h
      add(pf_desc, 'h40, 32'h1482_0001, 0, 0, 0, 1);
      add(pf_desc, 'h41, 0, 0, 32'h0015_D000, 0, 1);
      add(pf_desc, 'h42, 0, 32'h0015_D000, 0, 0, 1);
      add(pf_desc, 'h43, 0, 32'h0015_D000, 0, 32'h0004_0000, 1);
      add(pf_desc, 'h44, 0, 0, 32'h0000_2000, 0, 1);
      add(pf_desc, 'h45, 0, 32'h0000_2000, 0, 32'h0000_2000, 1);
      // ARI at 148h, SR-IOV at 150h
      add(pf_desc, 'h52, 32'h1501_000E, 0, 0, 0, 0);
      add(pf_desc, 'h53, 0, 0, 0, 0, 0);
      add(pf_desc, 'h54, 32'h0001_0010, 0, 0, 0, 0);
      add(pf_desc, 'h55, 0, 0, 0, 0, 0);
      add(pf_desc, 'h56, 0, 32'h0000_0019, 0, 0, 0);
      add(pf_desc, 'h57, 32'h0040_0040, 0, 0, 0, 0);
      add(pf_desc, 'h59, 32'h0001_0001, 0, 0, 0, 0);
      add(pf_desc, 'h5A, 32'h0101_0000, 0, 0, 0, 0);
      add(pf_desc, 'h5B, 32'h0000_0001, 0, 0, 0, 0);
      add(pf_desc, 'h5C, 0, 32'hFFFF_FFFF, 0, 32'h0000_0001, 0);
      add(pf_desc, 'h5D, 32'h0000_0004, 32'hFFFF_E000, 0, 0, 0);
      add(pf_desc, 'h5E, 0, 32'hFFFF_FFFF, 0, 0, 0);
      // VF header and capabilities
      add(vf_desc, 'h00, 32'hFFFF_FFFF, 0, 0, 0, 0);
      add(vf_desc, 'h01, 32'h0010_0000, 32'h0000_0004, 32'hF100_0000, 0, 0);
      add(vf_desc, 'h02, 32'h0200_0001, 0, 0, 0, 0);
      add(vf_desc, 'h0B, 32'h0101_ABCD, 0, 0, 0, 0);
      add(vf_desc, 'h0D, 32'h0000_0040, 0, 0, 0, 0);
      add(vf_desc, 'h10, 32'h0002_8010, 0, 0, 0, 0);
      add(vf_desc, 'h11, 32'h1000_8001, 0, 0, 0, 0);
      add(vf_desc, 'h12, 0, 0, 32'h000F_0000, 0, 0);
      add(vf_desc, 'h20, 32'h0007_0011, 32'hC000_0000, 0, 0, 0);
      add(vf_desc, 'h21, 32'h0000_1000, 0, 0, 0, 0);
      add(vf_desc, 'h22, 32'h0000_1800, 0, 0, 0, 0);
      add(vf_desc, 'h40, 32'h0001_000E, 0, 0, 0, 0);
      reset_all(1'b1);
    endfunction

    function void add(ref reg_desc_t descs[int], input int dword, logic [31:0] fixed,
                      logic [31:0] rw, logic [31:0] w1c, logic [31:0] reset, bit sticky);
      reg_desc_t entry;
      entry.fixed  = fixed;
      entry.rw     = rw;
      entry.w1c    = w1c;
      entry.reset  = reset;
      entry.sticky = sticky;
      descs[dword] = entry;
    endfunction

    static function int key(int func, int dword);
      return func * 1024 + dword;
    endfunction

    function void reset_function(int func, bit with_sticky);
      if (func == 0) begin
        foreach (pf_desc[dword]) begin
          if (with_sticky || !pf_desc[dword].sticky) value[key(0, dword)] = pf_desc[dword].reset;
        end
        vf_enable = 0;
        num_vfs   = 0;
        if (with_sticky) begin
          first_error = 0;
          header_log  = 0;
        end
      end else begin
        foreach (vf_desc[dword]) value[key(func, dword)] = vf_desc[dword].reset;
      end
    endfunction

    function void reset_all(bit with_sticky);
      for (int func = 0; func < NUM_FUNC; func++) reset_function(func, with_sticky);
      if (with_sticky) bus = 0;
    endfunction

    function bit known(int func, int dword);
      return (func == 0) ? pf_desc.exists(dword) : vf_desc.exists(dword);
    endfunction

    function logic [31:0] read(int func, int dword, bit link_up, bit pending);
      reg_desc_t        entry;
      logic      [31:0] data;
      if (func == 0 && dword == 'h46) return {27'd0, first_error};
      if (func == 0 && dword >= 'h47 && dword <= 'h4A) return header_log[(dword-'h47)*32+:32];
      if (func == 0 && dword == 'h58) return num_vfs;
      if (!known(func, dword)) return 0;
      if (func == 0) entry = pf_desc[dword];
      else entry = vf_desc[dword];
      data = entry.fixed | (value[key(func, dword)] & (entry.rw | entry.w1c));
      if (dword == 'h12 && pending) data[21] = 1'b1;
      if (func == 0 && dword == 'h14 && link_up) data[31:16] = 16'h0104;
      if (func == 0 && dword == 'h56) data[0] = vf_enable;
      return data;
    endfunction

    // Returns 1 when the write starts a reset: bit 0 FLR, bit 1 VF Enable cleared
    function bit [1:0] write(int func, int dword, logic [3:0] be, logic [31:0] wdata,
                             logic [7:0] req_bus);
      reg_desc_t        entry;
      logic      [31:0] mask;
      logic      [31:0] old;
      bit        [ 1:0] effect;
      mask   = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
      effect = 0;
      bus    = req_bus;
      if (dword == 'h12 && be[1] && wdata[15]) effect[0] = 1;
      if (func == 0 && dword == 'h58) begin
        logic [15:0] written;
        written = (16'(num_vfs) & ~mask[15:0]) | (wdata[15:0] & mask[15:0]);
        if (!vf_enable) num_vfs = (written > NUM_VF) ? NUM_VF : written;
        return effect;
      end
      if (func == 0 && dword == 'h56 && be[0]) begin
        if (vf_enable && !wdata[0]) effect[1] = 1;
        vf_enable = wdata[0];
      end
      if (!known(func, dword)) return effect;
      if (func == 0) entry = pf_desc[dword];
      else entry = vf_desc[dword];
      old                     = value[key(func, dword)];
      value[key(func, dword)] = (old & ~(entry.rw & mask)) | (wdata & entry.rw & mask);
      value[key(func, dword)] &= ~(wdata & entry.w1c & mask);
      return effect;
    endfunction

    function void set_bits(int func, int dword, logic [31:0] bits);
      value[key(func, dword)] |= bits;
    endfunction

    function logic [31:0] get(int func, int dword);
      return value[key(func, dword)];
    endfunction
  endclass

  cfg_model model;

  // ===========================================================================
  // Request driver and completion checks
  // ===========================================================================

  typedef struct {
    bit          write;
    int          func;
    int          dword;
    logic [3:0]  be;
    logic [31:0] wdata;
  } access_t;

  typedef struct {
    bit          with_data;
    bit          retry;
    int          func;
    logic [7:0]  tag;
    logic [15:0] requester_id;
    logic [2:0]  tc;
    logic [2:0]  attr;
    logic [31:0] data;
    logic [31:0] mask;
    int          dword;
  } expect_t;

  access_t                    access_q          [$];
  expect_t                    expect_q          [$];
  int                         credits_used;
  bit                         random_reads;
  int                         ready_percent;
  int unsigned                completions;
  int unsigned                messages          [3];
  bit                         pending_data;
  expect_t                    data_expect;
  bit          [         1:0] reset_effect_q    [$];
  int                         reset_func_q      [$];
  int unsigned                retries;
  int unsigned                first_after_end;

  // Reset window seen by requests, see below
  logic        [NUM_FUNC-1:0] window;
  logic        [NUM_FUNC-1:0] window_before     [3];
  logic        [NUM_FUNC-1:0] window_rise;
  logic        [NUM_FUNC-1:0] window_fall;
  logic        [NUM_FUNC-1:0] window_released;
  logic        [NUM_FUNC-1:0] window_start = '0;
  logic        [NUM_FUNC-1:0] window_request;

  task automatic access (bit write, int func, int dword, logic [3:0] be = 4'hF,
                         logic [31:0] wdata = 0);
    access_t item;
    item.write = write;
    item.func  = func;
    item.dword = dword;
    item.be    = be;
    item.wdata = wdata;
    access_q.push_back(item);
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (access_q.size() == 0 && expect_q.size() == 0 && !pending_data && !eg_req_valid &&
          !eg_msg_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // Requests leave in order, one a cycle at most, within the non-posted credits
  always @(negedge clk) begin
    req_valid <= 1'b0;
    if (rst_n && access_q.size() > 0 && credits_used < NP_CREDITS && $urandom_range(3) != 0) begin
      access_t       item;
      expect_t       expected;
      bit      [1:0] effect;
      item = access_q.pop_front();
      req.write       <= item.write;
      req.func        <= FUNC_W'(item.func);
      req.bus         <= 8'($urandom);
      req.dword       <= 10'(item.dword);
      req.byte_enable <= item.be;
      req.wdata       <= item.wdata;
      expected.tag          = 8'($urandom);
      expected.requester_id = 16'($urandom);
      expected.tc           = 3'($urandom);
      expected.attr         = 3'($urandom);
      req.info.tag          <= expected.tag;
      req.info.requester_id <= expected.requester_id;
      req.info.tc           <= expected.tc;
      req.info.attr         <= expected.attr;
      req_valid             <= 1'b1;
      #1;
      // A request in cycle i is judged on the function's state in cycle i - 2
      expected.retry     = window_before[1][item.func];
      expected.with_data = !item.write && !expected.retry;
      expected.func      = item.func;
      expected.dword     = item.dword;
      // Transactions Pending follows reads that the testbench starts at random
      expected.mask      = (random_reads && item.dword == 'h12) ? 32'hFFDF_FFFF : '1;
      if (expected.retry) begin
        expected.data = 0;
        retries++;
      end else if (item.write) begin
        effect        = model.write(item.func, item.dword, item.be, item.wdata, req.bus);
        expected.data = 0;
        if (effect != 0) begin
          reset_effect_q.push_back(effect);
          reset_func_q.push_back(item.func);
          if (effect[0] && item.func == 0) window_start = '1;
          else if (effect[0]) window_start[item.func] = 1'b1;
          if (effect[1]) window_start[NUM_FUNC-1:1] = '1;
        end
      end else begin
        expected.data = model.read(item.func, item.dword, pcie_link_up, outstanding[item.func]);
      end
      if (!expected.retry && window_before[1][item.func] != window_before[2][item.func]) begin
        first_after_end++;
      end
      expect_q.push_back(expected);
      credits_used++;
    end
  end

  always @(negedge clk) begin
    eg_req_ready  <= ($urandom_range(99) < ready_percent);
    eg_data_ready <= ($urandom_range(99) < ready_percent);
    eg_msg_ready  <= ($urandom_range(99) < ready_percent);
  end

  // Without completion credits egress takes no completion
  assign eg_req_taken = eg_req_ready && !cpl_block;

  always @(posedge clk) begin
    if (rst_n) monitor_egress();
  end

  task automatic monitor_egress();
    if (np_done) credits_used--;
    if (eg_msg_valid && eg_msg_ready) begin
      check(eg_msg.kind == EG_MSG && eg_msg.func == PF_FUNC, "message kind or function");
      case (eg_msg.msg_code)
        MSG_ERR_COR:      messages[0]++;
        MSG_ERR_NONFATAL: messages[1]++;
        MSG_ERR_FATAL:    messages[2]++;
        default:          check(0, $sformatf("message code %h", eg_msg.msg_code));
      endcase
    end
    if (eg_req_valid && eg_req_taken) begin
      if (expect_q.size() == 0) begin
        check(0, "completion without request");
      end else begin
        expect_t expected;
        expected = expect_q.pop_front();
        completions++;
        check(eg_req.kind == (expected.with_data ? EG_CPL_D : EG_CPL), $sformatf(
              "completion kind %s for dword %h", eg_req.kind.name(), expected.dword));
        check(
          eg_req.func == FUNC_W'(expected.func) && eg_req.tag == expected.tag &&
              eg_req.cpl_requester_id == expected.requester_id &&
              eg_req.cpl_tc == expected.tc && eg_req.cpl_attr == expected.attr,
          "completion routing fields");
        check(
          eg_req.cpl_status == (expected.retry ? CPL_CRS : CPL_SC) &&
              eg_req.cpl_byte_count == 12'd4 && eg_req.cpl_lower_addr == 0,
          $sformatf(
          "completion status %0d, byte count or lower address, func %0d dword %h",
          eg_req.cpl_status,
          expected.func,
          expected.dword
          ));
        check(eg_req.byte_count == (expected.with_data ? 4 : 0), "completion payload size");
        if (expected.with_data) begin
          check(!pending_data, "second CplD before the first one's data");
          pending_data = 1;
          data_expect  = expected;
        end
      end
    end
    if (eg_data_valid && eg_data_ready) begin
      check(pending_data, "data beat without CplD");
      check(eg_data.last, "data beat without last");
      check((eg_data.data[31:0] & data_expect.mask) === (data_expect.data & data_expect.mask),
            $sformatf(
            "func %0d dword %h read %h, expected %h",
            data_expect.func,
            data_expect.dword,
            eg_data.data[31:0],
            data_expect.data
            ));
      pending_data = 0;
    end
  endtask

  // ===========================================================================
  // Acknowledge units and outstanding reads
  // ===========================================================================

  int ack_delay_max;
  int quiesce_count [NUM_ACK_UNITS] [NUM_FUNC];
  int reset_count   [NUM_ACK_UNITS] [NUM_FUNC];
  int drain_count   [     NUM_FUNC];

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int unit = 0; unit < NUM_ACK_UNITS; unit++) begin
        quiesce_ack[unit] <= '0;
        reset_ack[unit]   <= '0;
      end
    end else begin
      for (int unit = 0; unit < NUM_ACK_UNITS; unit++) begin
        logic [NUM_FUNC-1:0] quiesce_next;
        logic [NUM_FUNC-1:0] reset_next;
        quiesce_next = quiesce_ack[unit];
        reset_next   = reset_ack[unit];
        for (int func = 0; func < NUM_FUNC; func++) begin
          if (func_ctrl.quiesce_req[func] && !quiesce_next[func]) begin
            if (quiesce_count[unit][func] == 0) quiesce_next[func] = 1'b1;
            else quiesce_count[unit][func]--;
          end else if (!func_ctrl.quiesce_req[func] && quiesce_next[func]) begin
            if ($urandom_range(2) == 0) quiesce_next[func] = 1'b0;
          end else if (!func_ctrl.quiesce_req[func]) begin
            quiesce_count[unit][func] = $urandom_range(ack_delay_max);
          end
          if (func_ctrl.reset_req[func] && !reset_next[func]) begin
            if (reset_count[unit][func] == 0) reset_next[func] = 1'b1;
            else reset_count[unit][func]--;
          end else if (!func_ctrl.reset_req[func] && reset_next[func]) begin
            if ($urandom_range(2) == 0) reset_next[func] = 1'b0;
          end else if (!func_ctrl.reset_req[func]) begin
            reset_count[unit][func] = $urandom_range(ack_delay_max);
          end
        end
        quiesce_ack[unit] <= quiesce_next;
        reset_ack[unit]   <= reset_next;
      end
    end
  end

  // Reads finish some time after the quiesce point, and none starts after the
  // quiesce request
  always @(negedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      logic [NUM_FUNC-1:0] next;
      next = outstanding;
      for (int func = 0; func < NUM_FUNC; func++) begin
        if (func_ctrl.quiesce_req[func]) begin
          if (next[func] && func_ctrl.quiesced[func]) begin
            if (drain_count[func] == 0) next[func] = 1'b0;
            else drain_count[func]--;
          end
        end else if (random_reads && $urandom_range(199) == 0) begin
          next[func]        = !next[func];
          drain_count[func] = $urandom_range(80);
        end
      end
      outstanding <= next;
    end
  end

  // ===========================================================================
  // Reset sequence monitor
  // ===========================================================================

  logic        [NUM_FUNC-1:0] prev_quiesce_req;
  logic        [NUM_FUNC-1:0] prev_quiesced;
  logic        [NUM_FUNC-1:0] prev_reset_req;
  logic        [NUM_FUNC-1:0] prev_quiesce_all;
  logic        [NUM_FUNC-1:0] prev_reset_all;
  logic        [NUM_FUNC-1:0] prev_outstanding;
  logic        [NUM_FUNC-1:0] expected_reset;
  int unsigned                resets_done      [NUM_FUNC];
  int unsigned                group_resets;
  bit                         hot_expected;
  int                         request_age      [NUM_FUNC];

  always @(posedge clk) begin
    if (rst_n) begin
      logic [NUM_FUNC-1:0] quiesce_all;
      logic [NUM_FUNC-1:0] reset_all;
      logic [NUM_FUNC-1:0] rose;
      quiesce_all = '1;
      reset_all   = '1;
      for (int unit = 0; unit < NUM_ACK_UNITS; unit++) begin
        quiesce_all &= quiesce_ack[unit];
        reset_all &= reset_ack[unit];
      end
      rose = func_ctrl.quiesce_req & ~prev_quiesce_req;
      if (rose != 0) begin
        check((rose & ~expected_reset) == 0, $sformatf(
              "unexpected reset of %h", rose & ~expected_reset));
        if (rose[PF_FUNC]) begin
          check(&rose, "PF reset does not start every function together");
        end
      end
      for (int func = 0; func < NUM_FUNC; func++) begin
        if (func_ctrl.quiesced[func] && !prev_quiesced[func]) begin
          check(prev_quiesce_all[func] && prev_quiesce_req[func], $sformatf(
                "func %0d quiesced before every quiesce ack", func));
        end
        if (func_ctrl.reset_req[func] && !prev_reset_req[func]) begin
          check(prev_quiesced[func] && !prev_outstanding[func], $sformatf(
                "func %0d reset before its reads drained", func));
        end
        if (!func_ctrl.quiesce_req[func] && prev_quiesce_req[func]) begin
          check(
            prev_reset_req[func] && prev_reset_all[func] && !func_ctrl.quiesced[func] &&
                !func_ctrl.reset_req[func],
            $sformatf("func %0d released out of order", func));
          resets_done[func]++;
          expected_reset[func] = 1'b0;
        end
        if (func_ctrl.quiesce_req[func]) begin
          request_age[func]++;
        end else begin
          request_age[func] = 0;
        end
        if (request_age[func] > 2) begin
          check(
            !func_ctrl.bus_master[func] && !func_ctrl.memory_enable[func] &&
                !func_ctrl.msix_enable[func],
            $sformatf("func %0d enabled during reset", func));
        end
      end
      // The model takes reset values where step 4 starts
      if (func_ctrl.reset_req[PF_FUNC] && !prev_reset_req[PF_FUNC]) begin
        model.reset_all(hot_expected);
        hot_expected = 0;
        group_resets++;
      end else begin
        for (int func = 1; func < NUM_FUNC; func++) begin
          if (func_ctrl.reset_req[func] && !prev_reset_req[func]) model.reset_function(func, 0);
        end
      end
      prev_quiesce_all = quiesce_all;
      prev_reset_all   = reset_all;
    end
    prev_quiesce_req = func_ctrl.quiesce_req;
    prev_quiesced    = func_ctrl.quiesced;
    prev_reset_req   = func_ctrl.reset_req;
    prev_outstanding = outstanding;
  end

  // Resets asked for by configuration writes, in request order
  always @(posedge clk) begin
    while (reset_effect_q.size() > 0) begin
      bit [1:0] effect;
      int       func;
      effect = reset_effect_q.pop_front();
      func   = reset_func_q.pop_front();
      if (effect[0] && func == 0) expected_reset = '1;
      else if (effect[0]) expected_reset[func] = 1'b1;
      if (effect[1]) expected_reset[NUM_FUNC-1:1] = '1;
    end
  end

  // Reads of one function in most cycles until every reset window has closed,
  // so that some land in the first cycle after a reset ends
  task automatic poll_resets(int func);
    int guard;
    guard = 0;
    while (access_q.size() > 0) @(posedge clk);
    repeat (3) @(posedge clk);
    while ((expected_reset != 0 || window != 0) && guard < 100000) begin
      if (access_q.size() < 2) access (0, func, 'h00);
      @(posedge clk);
      guard++;
    end
    repeat (6) begin
      if (access_q.size() < 2) access (0, func, 'h00);
      @(posedge clk);
    end
  endtask

  task automatic wait_resets();
    int guard;
    guard = 0;
    while ((expected_reset != 0 || func_ctrl.quiesce_req != 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    check(expected_reset == 0, $sformatf("resets never finished: %h", expected_reset));
  endtask

  // ===========================================================================
  // Reset window seen by requests
  // ===========================================================================

  // A function is in reset from the second cycle after the write that starts
  // its reset enters, or the cycle after the hot reset pulse, until the
  // sequencer sees every acknowledge low after the release. It leaves reset
  // two cycles after that cycle, unless another reset of it was asked for.
  always @(posedge clk) begin
    if (!rst_n) begin
      window          <= '0;
      window_rise     <= '0;
      window_fall     <= '0;
      window_released <= '0;
      window_request  <= '0;
      for (int i = 0; i < 3; i++) window_before[i] <= '0;
    end else begin
      logic [NUM_FUNC-1:0] ack_any;
      logic [NUM_FUNC-1:0] released;
      logic [NUM_FUNC-1:0] fall;
      ack_any = '0;
      for (int unit = 0; unit < NUM_ACK_UNITS; unit++) begin
        ack_any |= quiesce_ack[unit] | reset_ack[unit];
      end
      released = window_released | (window_request & ~func_ctrl.quiesce_req);
      fall     = '0;
      if (released[PF_FUNC] && ack_any == '0) fall = '1;
      for (int func = 1; func < NUM_FUNC; func++) begin
        if (released[func] && !ack_any[func] && !window[PF_FUNC]) fall[func] = 1'b1;
      end
      fall &= ~(window_start | window_rise);
      window_released <= released & ~fall;
      window_fall     <= fall;
      window_rise     <= window_start;
      window_start = '0;
      window_request   <= func_ctrl.quiesce_req;
      window           <= (window & ~window_fall) | window_rise | (pcie_hot_reset ? '1 : '0);
      window_before[0] <= window;
      window_before[1] <= window_before[0];
      window_before[2] <= window_before[1];
    end
  end

  // ===========================================================================
  // Outputs against the model
  // ===========================================================================

  task automatic check_outputs();
    logic [31:0] command;
    logic [31:0] dev_ctrl;
    logic [31:0] msix;
    logic [ 2:0] mps;
    logic [ 2:0] mrrs;
    command  = model.get(0, 'h01);
    dev_ctrl = model.get(0, 'h12);
    msix     = model.get(0, 'h20);
    mps      = dev_ctrl[7:5];
    mrrs     = dev_ctrl[14:12];
    check(func_ctrl.bus == model.bus, $sformatf("bus %h, expected %h", func_ctrl.bus, model.bus));
    check(func_ctrl.mps == ((mps == 0) ? MPS_128 : MPS_256), "mps");
    check(func_ctrl.mrrs == ((mrrs == 0) ? MRRS_128 : (mrrs == 1) ? MRRS_256 : MRRS_512), "mrrs");
    check(bar_map.pf_bar0 == {model.get(0, 'h05), model.get(0, 'h04)} >> 20, "PF BAR0 map");
    check(bar_map.vf_bar0 == {model.get(0, 'h5E), model.get(0, 'h5D)} >> 13, "VF BAR0 map");
    check(bar_map.num_vfs == FUNC_W'(model.num_vfs), "NumVFs map");
    check(
      func_ctrl.enable[0] && func_ctrl.memory_enable[0] == command[1] &&
          func_ctrl.bus_master[0] == command[2] && func_ctrl.msix_enable[0] == msix[31] &&
          func_ctrl.msix_mask[0] == msix[30],
      "PF controls");
    for (int vf = 1; vf < NUM_FUNC; vf++) begin
      bit exists;
      exists = model.vf_enable && vf <= model.num_vfs;
      check(func_ctrl.enable[vf] == exists, $sformatf("VF %0d enable", vf));
      check(func_ctrl.memory_enable[vf] == (exists && model.get(0, 'h56) >> 3 & 1), $sformatf(
            "VF %0d memory enable", vf));
      check(func_ctrl.bus_master[vf] == (exists && model.get(vf, 'h01) >> 2 & 1), $sformatf(
            "VF %0d bus master", vf));
      check(func_ctrl.msix_enable[vf] == (exists && model.get(vf, 'h20) >> 31 & 1), $sformatf(
            "VF %0d MSI-X enable", vf));
      check(func_ctrl.msix_mask[vf] == (model.get(vf, 'h20) >> 30 & 1), $sformatf(
            "VF %0d function mask", vf));
    end
  endtask

  // ===========================================================================
  // AER model
  // ===========================================================================

  int unsigned expected_messages[3];

  function automatic int unc_bit(err_kind_e kind);
    case (kind)
      ERR_MALFORMED:       return 18;
      ERR_UNSUPPORTED:     return 20;
      ERR_POISONED:        return 12;
      ERR_UNEXPECTED_CPL:  return 16;
      ERR_CPL_TIMEOUT:     return 14;
      ERR_COMPLETER_ABORT: return 15;
      default:             return -1;
    endcase
  endfunction

  // Error signalling rules of the PCI Express Base Specification, with the
  // advisory non-fatal cases for a UR completion and an unexpected completion
  function automatic bit [2:0] model_error(err_event_t event_in, bit from_ingress,
                                           ref bit log_free);
    int          bit_index;
    bit          fatal;
    bit          masked;
    bit          advisory;
    bit          posted;
    bit          unsupported;
    bit   [ 2:0] message;
    logic [31:0] status_bits;
    logic [31:0] dev_ctrl;
    logic [31:0] command;
    bit_index = unc_bit(event_in.kind);
    message   = 0;
    if (bit_index < 0) return 0;
    dev_ctrl = model.get(0, 'h12);
    command = model.get(0, 'h01);
    fatal = model.get(0, 'h43) >> bit_index & 1;
    masked = model.get(0, 'h42) >> bit_index & 1;
    unsupported = event_in.kind == ERR_UNSUPPORTED;
    posted = (event_in.header[4:0] == 0 && event_in.header[6]) || (event_in.header[4:3] == 2'b10);
    advisory    = !fatal && (event_in.kind == ERR_UNEXPECTED_CPL ||
                             (unsupported && from_ingress && !posted));
    status_bits = unsupported ? 32'h0008_0000 : 0;
    if (!masked && log_free) begin
      log_free          = 0;
      model.first_error = bit_index;
      for (int word = 0; word < 4; word++) begin
        for (int lane = 0; lane < 4; lane++) begin
          model.header_log[word*32+(3-lane)*8+:8] = event_in.header[word*32+lane*8+:8];
        end
      end
    end
    model.set_bits(0, 'h41, 32'd1 << bit_index);
    if (advisory) begin
      model.set_bits(0, 'h44, 32'h2000);
      status_bits |= 32'h0001_0000;
      if (!(model.get(0, 'h45) >> 13 & 1) && dev_ctrl[0]) message[0] = 1;
    end else begin
      status_bits |= fatal ? 32'h0004_0000 : 32'h0002_0000;
      if (!masked && !(unsupported && !dev_ctrl[3])) begin
        if (fatal && (dev_ctrl[2] || command[8])) message[2] = 1;
        if (!fatal && (dev_ctrl[1] || command[8])) message[1] = 1;
      end
    end
    if (event_in.func < NUM_FUNC) begin
      model.set_bits(event_in.func, 'h12, status_bits);
      // Detected Parity Error (also of a poisoned request logged as
      // unsupported), Master Data Parity Error of a poisoned completion
      // under the PF's Parity Error Response, and Signaled System Error under
      // the PF's SERR# Enable
      if (event_in.kind == ERR_POISONED ||
          (unsupported && from_ingress && event_in.header[22] && event_in.header[6])) begin
        model.set_bits(event_in.func, 'h01, 32'h8000_0000);
      end
      if (event_in.kind == ERR_POISONED && !from_ingress && command[6]) begin
        model.set_bits(event_in.func, 'h01, 32'h0100_0000);
      end
      if ((message[1] || message[2]) && command[8]) begin
        model.set_bits(event_in.func, 'h01, 32'h4000_0000);
      end
    end
    return message;
  endfunction

  function automatic err_event_t random_error(int max_func);
    err_event_t event_out;
    err_kind_e kinds[6] = '{
      ERR_MALFORMED,
      ERR_UNSUPPORTED,
      ERR_POISONED,
      ERR_UNEXPECTED_CPL,
      ERR_CPL_TIMEOUT,
      ERR_COMPLETER_ABORT
    };
    logic [7:0] types[6] = '{8'h00, 8'h20, 8'h40, 8'h60, 8'h04, 8'h30};
    event_out.kind        = kinds[$urandom_range(5)];
    event_out.func        = FUNC_W'($urandom_range(max_func));
    event_out.header      = {$urandom, $urandom, $urandom, $urandom};
    event_out.header[7:0] = types[$urandom_range(5)];
    return event_out;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  int pf_dwords[$];
  int vf_dwords[$];

  task automatic read_all(int func);
    if (func == 0) begin
      foreach (pf_dwords[i]) access (0, 0, pf_dwords[i]);
    end else begin
      foreach (vf_dwords[i]) access (0, func, vf_dwords[i]);
    end
  endtask

  task automatic enable_vfs(int count);
    access (1, 0, 'h58, 4'h3, count);
    access (1, 0, 'h56, 4'h1, 32'h19);
    drain();
  endtask

  task automatic test_regs();
    // Reset values of every capability, then BAR sizing
    read_all(0);
    for (int vf = 1; vf <= NUM_VF; vf += 9) read_all(vf);
    for (int i = 0; i < 40; i++) access (0, 0, $urandom_range(1023));
    drain();
    access (1, 0, 'h04, 4'hF, 32'hFFFF_FFFF);
    access (1, 0, 'h05, 4'hF, 32'hFFFF_FFFF);
    access (1, 0, 'h5D, 4'hF, 32'hFFFF_FFFF);
    access (1, 0, 'h5E, 4'hF, 32'hFFFF_FFFF);
    foreach (pf_dwords[i]) access (0, 0, pf_dwords[i]);
    drain();
    check(model.read(0, 'h04, 1, 0) == 32'hFFF0_0004, "model BAR0 sizing");
    check(model.read(0, 'h5D, 1, 0) == 32'hFFFF_E004, "model VF BAR0 sizing");
    check_outputs();

    // NumVFs: clamped, then ignored while VF Enable is set
    access (1, 0, 'h58, 4'h3, 200);
    access (0, 0, 'h58);
    access (1, 0, 'h58, 4'h1, 5);
    access (1, 0, 'h56, 4'h1, 32'h19);
    access (1, 0, 'h58, 4'h3, 40);
    access (1, 0, 'h58, 4'h1, 3);
    access (0, 0, 'h58);
    drain();
    check(model.num_vfs == 5, "model NumVFs held");
    check_outputs();
    access (1, 0, 'h58, 4'hF, 64);
    drain();
    check_outputs();

    // Random writes to every register, with byte enables
    for (int round = 0; round < 600; round++) begin
      int          func;
      int          dword;
      logic [31:0] data;
      logic [ 3:0] be;
      func = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, NUM_VF);
      dword = (func == 0) ? pf_dwords[$urandom_range(pf_dwords.size()-1)] :
        vf_dwords[$urandom_range(vf_dwords.size()-1)];
      if ($urandom_range(9) == 0) dword = $urandom_range(1023);
      data = $urandom;
      be   = 4'($urandom);
      // Resets and VF Enable changes are covered by their own test
      if (dword == 'h12) data[15] = 1'b0;
      if (dword == 'h56) data[0] = 1'b1;
      if ($urandom_range(1) == 0) access (1, func, dword, be, data);
      else access (0, func, dword);
      if (round % 100 == 99) begin
        drain();
        check_outputs();
      end
    end
    drain();
    for (int vf = 1; vf <= NUM_VF; vf++) read_all(vf);
    read_all(0);
    drain();
    check_outputs();

    // Transactions Pending and link status
    outstanding[3] = 1'b1;
    access (0, 3, 'h12);
    drain();
    outstanding[3] = 1'b0;
    pcie_link_up   = 1'b0;
    access (0, 0, 'h14);
    drain();
    pcie_link_up = 1'b1;
    access (0, 0, 'h14);
    drain();
  endtask

  task automatic test_flr();
    random_reads = 1;
    enable_vfs(NUM_VF);
    for (int vf = 1; vf <= NUM_VF; vf++) begin
      access (1, vf, 'h01, 4'h1, 32'h4);
      access (1, vf, 'h20, 4'h8, 32'hC000_0000);
    end
    access (1, 0, 'h01, 4'h3, 32'h106);
    drain();
    check_outputs();

    // VF FLRs, some overlapping, with reads of the VFs while they run
    for (int round = 0; round < 12; round++) begin
      int count;
      int first;
      count = $urandom_range(1, 4);
      first = $urandom_range(1, NUM_VF - 4);
      for (int i = 0; i < count; i++) begin
        int vf;
        vf = first + i;
        access (1, vf, 'h12, 4'h2, 32'h8000);
        access (0, vf, 'h00);
        access (0, vf, 'h11);
      end
      poll_resets(first);
      drain();
      wait_resets();
      drain();
      check_outputs();
      for (int vf = 1; vf <= NUM_VF; vf += 7) read_all(vf);
      drain();
      for (int vf = 1; vf <= NUM_VF; vf++) begin
        access (1, vf, 'h01, 4'h1, 32'h4);
      end
      drain();
    end

    // Clearing VF Enable resets every VF
    access (1, 0, 'h56, 4'h1, 32'h0);
    drain();
    wait_resets();

    // VF Enable set again while the resets of a second clear run
    access (1, 0, 'h56, 4'h1, 32'h0);
    access (1, 0, 'h56, 4'h1, 32'h19);
    poll_resets(3);
    drain();
    wait_resets();
    drain();
    check_outputs();
    for (int vf = 1; vf <= NUM_VF; vf += 5) read_all(vf);
    drain();

    // PF FLR, then hot reset
    enable_vfs(20);
    access (1, 0, 'h42, 4'hF, 32'h0001_0000);
    access (1, 0, 'h12, 4'h3, 32'h802F);
    access (0, 0, 'h00);
    poll_resets(0);
    drain();
    wait_resets();
    drain();
    check_outputs();
    read_all(0);
    read_all(7);
    drain();
    enable_vfs(9);
    access (1, 0, 'h42, 4'hF, 32'h0001_0000);
    drain();
    @(negedge clk);
    pcie_hot_reset = 1'b1;
    expected_reset = '1;
    hot_expected   = 1;
    @(negedge clk);
    pcie_hot_reset = 1'b0;
    poll_resets(0);
    wait_resets();
    drain();
    check_outputs();
    read_all(0);
    drain();
    check(group_resets == 2, $sformatf("%0d PF resets seen", group_resets));
    check(retries > 0 && first_after_end > 0, $sformatf(
          "%0d requests in reset, %0d in the first cycle after a reset", retries, first_after_end));
    random_reads = 0;
  endtask

  task automatic send_errors(err_event_t first, bit first_valid, err_event_t second,
                             bit second_valid);
    bit [2:0] message;
    bit       log_free;
    message = 0;
    @(negedge clk);
    // Both errors of a cycle see the log as it was before them
    log_free        = !(model.get(0, 'h41) >> model.first_error & 1);
    tlprx_err_valid = first_valid;
    tlprx_err       = first;
    cpl_err_valid   = second_valid;
    cpl_err         = second;
    if (first_valid) message |= model_error(first, 1, log_free);
    if (second_valid) message |= model_error(second, 0, log_free);
    for (int i = 0; i < 3; i++) expected_messages[i] += message[i];
    @(negedge clk);
    tlprx_err_valid = 1'b0;
    cpl_err_valid   = 1'b0;
  endtask

  task automatic test_aer();
    err_event_t none;
    none = '0;
    enable_vfs(16);
    for (int round = 0; round < 300; round++) begin
      // New enables, masks and severities now and then
      if (round % 25 == 0) begin
        access (1, 0, 'h01, 4'h2, $urandom);
        access (1, 0, 'h12, 4'h1, $urandom & 32'hF);
        access (1, 0, 'h42, 4'hF, $urandom & $urandom);
        access (1, 0, 'h43, 4'hF, $urandom);
        access (1, 0, 'h45, 4'hF, $urandom);
        drain();
      end
      // Single errors: each message is checked on its own
      send_errors(random_error(16), 1, none, 0);
      repeat (12) @(posedge clk);
      drain();
      for (int i = 0; i < 3; i++) begin
        check(messages[i] == expected_messages[i], $sformatf(
              "round %0d message %0d: %0d sent, %0d expected",
              round,
              i,
              messages[i],
              expected_messages[i]
              ));
        messages[i] = expected_messages[i];
      end
      if (round % 10 == 9) begin
        for (int dword = 'h40; dword <= 'h4A; dword++) access (0, 0, dword);
        access (0, 0, 'h12);
        for (int vf = 1; vf <= 16; vf++) access (0, vf, 'h12);
        drain();
        // Clear the status so that the log takes the next error
        access (1, 0, 'h41, 4'hF, $urandom);
        access (1, 0, 'h44, 4'hF, $urandom);
        access (1, 0, 'h12, 4'h4, $urandom);
        drain();
      end
    end

    // Both sources in one cycle, and back to back
    for (int round = 0; round < 100; round++) begin
      int sent[3];
      for (int i = 0; i < 3; i++) sent[i] = messages[i];
      send_errors(random_error(16), 1, random_error(16), 1);
      repeat (12) @(posedge clk);
      drain();
      // Messages of one kind pending together may merge into one
      for (int i = 0; i < 3; i++) begin
        check(
          (messages[i] > sent[i]) == (expected_messages[i] > sent[i]) &&
              messages[i] <= expected_messages[i],
          $sformatf(
          "burst message %0d: %0d sent, %0d expected",
          i,
          messages[i] - sent[i],
          expected_messages[i] - sent[i]
          ));
        messages[i] = expected_messages[i];
      end
      if (round % 10 == 9) begin
        for (int dword = 'h40; dword <= 'h4A; dword++) access (0, 0, dword);
        for (int vf = 0; vf <= 16; vf++) access (0, vf, 'h12);
        drain();
        access (1, 0, 'h41, 4'hF, 32'hFFFF_FFFF);
        access (1, 0, 'h44, 4'hF, 32'hFFFF_FFFF);
        drain();
      end
    end
  endtask

  // An error message leaves while a completion waits for completion credits
  function automatic bit completion_presented();
    return eg_req_valid;
  endfunction

  task automatic test_msg_pass();
    err_event_t error;
    bit [  2:0] message;
    bit         log_free;
    int         waited;
    access (1, 0, 'h12, 4'h1, 32'hF);
    access (1, 0, 'h43, 4'hF, 32'hFFFF_FFFF);
    drain();
    for (int round = 0; round < 20; round++) begin
      int sent[3];
      for (int i = 0; i < 3; i++) sent[i] = messages[i];
      @(negedge clk);
      cpl_block = 1;
      access (0, 0, 'h00);
      waited = 0;
      while (!completion_presented() && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      check(completion_presented(), "completion not presented");

      error             = random_error(16);
      error.kind        = ERR_MALFORMED;
      error.header[7:0] = 8'h40;
      @(negedge clk);
      log_free        = !(model.get(0, 'h41) >> model.first_error & 1);
      tlprx_err_valid = 1'b1;
      tlprx_err       = error;
      message         = model_error(error, 1, log_free);
      for (int i = 0; i < 3; i++) expected_messages[i] += message[i];
      @(negedge clk);
      tlprx_err_valid = 1'b0;
      check(message == 3'b100, "malformed TLP does not ask for ERR_FATAL");

      repeat (200) @(posedge clk);
      check(messages[2] == sent[2] + 1, $sformatf(
            "round %0d: ERR_FATAL not sent while a completion waits", round));
      check(completion_presented() && expect_q.size() == 1, "completion taken without credits");
      @(negedge clk);
      cpl_block = 0;
      drain();
      messages[2] = expected_messages[2];
      access (1, 0, 'h41, 4'hF, 32'hFFFF_FFFF);
      drain();
    end
  endtask

  // A UR or CA completion to a read of the function
  task automatic send_abort(int func, bit target);
    @(negedge clk);
    abort_valid  = 1'b1;
    abort_target = target;
    abort_func   = FUNC_W'(func);
    model.set_bits(func, 'h01, target ? 32'h1000_0000 : 32'h2000_0000);
    @(negedge clk);
    abort_valid = 1'b0;
  endtask

  // Status register error bits of the PF and of VFs, set by errors of every
  // kind and cleared by writes of 1, then cleared by a VF FLR and a PF FLR
  task automatic test_status();
    err_event_t none;
    none = '0;
    enable_vfs(8);
    for (int round = 0; round < 200; round++) begin
      if (round % 20 == 0) begin
        access (1, 0, 'h01, 4'h3, $urandom);
        access (1, 0, 'h12, 4'h1, $urandom & 32'hF);
        access (1, 0, 'h42, 4'hF, $urandom & $urandom);
        access (1, 0, 'h43, 4'hF, $urandom);
        drain();
      end
      case ($urandom_range(
        3
      ))
        0:       send_errors(random_error(8), 1, none, 0);
        1:       send_errors(none, 0, random_error(8), 1);
        2:       send_errors(random_error(8), 1, random_error(8), 1);
        default: send_abort($urandom_range(8), $urandom_range(1));
      endcase
      repeat (6) @(posedge clk);
      drain();
      for (int i = 0; i < 3; i++) messages[i] = expected_messages[i];
      if (round % 8 == 7) begin
        for (int func = 0; func <= 8; func++) access (0, func, 'h01);
        drain();
        for (int func = 0; func <= 8; func++) begin
          if ($urandom_range(1) == 0) access (1, func, 'h01, 4'h8, $urandom);
        end
        drain();
        for (int func = 0; func <= 8; func++) access (0, func, 'h01);
        drain();
      end
    end

    // Poisoned TLPs received by the PF and by VF 3 with Parity Error Response
    // set, then a VF FLR of VF 3
    for (int func = 0; func <= 8; func++) access (1, func, 'h01, 4'h8, 32'hFF00_0000);
    access (1, 0, 'h01, 4'h3, 32'h0146);
    drain();
    for (int func = 0; func <= 3; func += 3) begin
      err_event_t poisoned;
      poisoned        = random_error(0);
      poisoned.kind   = ERR_POISONED;
      poisoned.func   = FUNC_W'(func);
      poisoned.header = '0;
      send_errors(poisoned, 1, none, 0);
      send_errors(none, 0, poisoned, 1);
      send_abort(func, 0);
      send_abort(func, 1);
    end
    repeat (6) @(posedge clk);
    drain();
    check(model.get(0, 'h01) >> 31 & 1, "model: PF Detected Parity Error not set");
    check(model.get(3, 'h01) >> 31 & 1, "model: VF 3 Detected Parity Error not set");
    check((model.get(0, 'h01) >> 28 & 3) == 3, "model: PF abort bits not set");
    check(model.get(3, 'h01) >> 24 & 1, "model: VF 3 Master Data Parity Error not set");
    for (int func = 0; func <= 8; func++) access (0, func, 'h01);
    drain();
    access (1, 3, 'h12, 4'h2, 32'h8000);
    poll_resets(3);
    drain();
    wait_resets();
    drain();
    for (int func = 0; func <= 8; func++) access (0, func, 'h01);
    drain();

    // PF FLR clears the PF's bits
    access (1, 0, 'h12, 4'h2, 32'h8000);
    poll_resets(0);
    drain();
    wait_resets();
    drain();
    access (0, 0, 'h01);
    drain();
    check_outputs();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    errors            = 0;
    checks            = 0;
    cycle             = 0;
    completions       = 0;
    credits_used      = 0;
    pending_data      = 0;
    ready_percent     = 70;
    ack_delay_max     = 30;
    random_reads      = 0;
    cpl_block         = 0;
    group_resets      = 0;
    hot_expected      = 0;
    expected_reset    = '0;
    messages          = '{0, 0, 0};
    expected_messages = '{0, 0, 0};
    foreach (request_age[func]) request_age[func] = 0;
    model = new();
    pf_dwords = '{
      'h00,
      'h01,
      'h02,
      'h03,
      'h04,
      'h05,
      'h06,
      'h09,
      'h0B,
      'h0C,
      'h0D,
      'h0F,
      'h10,
      'h11,
      'h12,
      'h13,
      'h14,
      'h15,
      'h19,
      'h1A,
      'h1B,
      'h1C,
      'h1D,
      'h20,
      'h21,
      'h22,
      'h23,
      'h40,
      'h41,
      'h42,
      'h43,
      'h44,
      'h45,
      'h46,
      'h47,
      'h48,
      'h49,
      'h4A,
      'h4B,
      'h52,
      'h53,
      'h54,
      'h55,
      'h56,
      'h57,
      'h58,
      'h59,
      'h5A,
      'h5B,
      'h5C,
      'h5D,
      'h5E,
      'h5F,
      'h62,
      'h63,
      'h64
    };
    vf_dwords = '{
      'h00,
      'h01,
      'h02,
      'h03,
      'h04,
      'h05,
      'h0B,
      'h0D,
      'h10,
      'h11,
      'h12,
      'h13,
      'h14,
      'h20,
      'h21,
      'h22,
      'h23,
      'h40,
      'h41,
      'h42,
      'h54,
      'h56
    };
    if (!$value$plusargs("test=%s", test)) test = "regs";

    rst_n           = 1'b0;
    req_valid       = 1'b0;
    req             = '0;
    pcie_link_up    = 1'b1;
    pcie_hot_reset  = 1'b0;
    tlprx_err_valid = 1'b0;
    cpl_err_valid   = 1'b0;
    tlprx_err       = '0;
    cpl_err         = '0;
    abort_valid     = 1'b0;
    abort_target    = 1'b0;
    abort_func      = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test)
      "regs":     test_regs();
      "flr":      test_flr();
      "aer":      test_aer();
      "msg_pass": test_msg_pass();
      "status":   test_status();
      default:    check(0, $sformatf("unknown test %s", test));
    endcase
    drain();

    $display("%0d checks, %0d completions, %0d group resets, messages %0d/%0d/%0d", checks,
             completions, group_resets, messages[0], messages[1], messages[2]);
    $display("%0d requests answered with CRS, %0d in the first cycle after a reset", retries,
             first_after_end);
    if (errors == 0 && checks > 0 && completions > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
