// =============================================================================
// hep_cfg_space_aer.sv : AER registers, error logging and signalling
// =============================================================================

module hep_cfg_space_aer
  import hep_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    tlprx_cfg_err_valid,
  input  err_event_t              tlprx_cfg_err,
  input  logic                    cpl_cfg_err_valid,
  input  err_event_t              cpl_cfg_err,
  input  logic                    cfg_aer_write,
  input  logic       [       3:0] cfg_aer_dword,
  input  logic       [       3:0] cfg_aer_byte_enable,
  input  logic       [      31:0] cfg_aer_wdata,
  input  logic       [       3:0] cfg_aer_read_dword,
  output logic       [      31:0] aer_cfg_rdata,
  input  logic                    cfg_aer_serr_enable,
  input  logic       [       3:0] cfg_aer_report_enable,
  input  logic                    cfg_aer_sticky_clear,
  output logic       [       1:0] aer_cfg_status_valid,
  output logic       [FUNC_W-1:0] aer_cfg_status_func  [2],
  output logic       [       3:0] aer_cfg_status_bits  [2],
  output logic       [       1:0] aer_cfg_poisoned,
  output logic       [       1:0] aer_cfg_signaled,
  output logic                    aer_cfg_msg_cor,
  output logic                    aer_cfg_msg_nonfatal,
  output logic                    aer_cfg_msg_fatal
);

  // ===========================================================================
  // Register layout
  // ===========================================================================

  localparam logic [31:0] AER_HEADER = 32'h1482_0001;
  localparam int UNC_POISONED = 12;
  localparam int UNC_CPL_TIMEOUT = 14;
  localparam int UNC_COMPL_ABORT = 15;
  localparam int UNC_UNEXP_CPL = 16;
  localparam int UNC_MALFORMED = 18;
  localparam int UNC_UNSUPPORTED = 20;
  localparam logic [31:0] UNC_IMPLEMENTED = 32'h0015_D000;
  localparam logic [31:0] UNC_SEVERITY_RST = 32'h0004_0000;
  localparam int COR_ADVISORY = 13;
  localparam logic [31:0] COR_IMPLEMENTED = 32'h0000_2000;
  localparam logic [31:0] COR_MASK_RST = 32'h0000_2000;

  localparam logic [3:0] DW_HEADER = 4'd0;
  localparam logic [3:0] DW_UNC_STATUS = 4'd1;
  localparam logic [3:0] DW_UNC_MASK = 4'd2;
  localparam logic [3:0] DW_UNC_SEVER = 4'd3;
  localparam logic [3:0] DW_COR_STATUS = 4'd4;
  localparam logic [3:0] DW_COR_MASK = 4'd5;
  localparam logic [3:0] DW_CAP_CTRL = 4'd6;
  localparam logic [3:0] DW_LOG_0 = 4'd7;
  localparam logic [3:0] DW_LOG_1 = 4'd8;
  localparam logic [3:0] DW_LOG_2 = 4'd9;
  localparam logic [3:0] DW_LOG_3 = 4'd10;

  // Device Status bits and Device Control enables, in register order
  localparam int STA_CORRECTABLE = 0;
  localparam int STA_NONFATAL = 1;
  localparam int STA_FATAL = 2;
  localparam int STA_UNSUPPORTED = 3;

  // ===========================================================================
  // Stage 1: register and classify
  // ===========================================================================

  typedef struct packed {
    logic [4:0]        unc_bit;
    logic              unsupported;
    logic              poisoned;
    logic              advisory_case;
    logic [FUNC_W-1:0] func;
    logic [127:0]      log;
  } err_class_t;

  err_event_t err_in        [2];
  logic       err_in_valid  [2];
  err_class_t err_s1_q      [2];
  logic       err_valid_s1_q[2];

  assign err_in[0]       = tlprx_cfg_err;
  assign err_in[1]       = cpl_cfg_err;
  assign err_in_valid[0] = tlprx_cfg_err_valid;
  assign err_in_valid[1] = cpl_cfg_err_valid;

  // Byte 0 of the TLP header is in bits 7:0 of the event and in bits 31:24
  // of the first Header Log register.
  function automatic logic [127:0] header_log_order(logic [127:0] header);
    for (int word = 0; word < 4; word++) begin
      for (int lane = 0; lane < 4; lane++) begin
        header_log_order[word*32+(3-lane)*8+:8] = header[word*32+lane*8+:8];
      end
    end
  endfunction

  // Posted requests: memory writes and messages
  function automatic logic is_posted(logic with_data, logic [4:0] tlp_type);
    return ((tlp_type == 5'b00000) && with_data) || (tlp_type[4:3] == 2'b10);
  endfunction

  for (genvar source = 0; source < 2; source++) begin : g_source
    err_class_t classified;
    logic       classified_valid;

    always_comb begin
      classified       = '0;
      classified_valid = err_in_valid[source];
      classified.func  = err_in[source].func;
      classified.log   = header_log_order(err_in[source].header);
      case (err_in[source].kind)
        ERR_MALFORMED:       classified.unc_bit = 5'(UNC_MALFORMED);
        ERR_UNSUPPORTED:     classified.unc_bit = 5'(UNC_UNSUPPORTED);
        ERR_POISONED:        classified.unc_bit = 5'(UNC_POISONED);
        ERR_UNEXPECTED_CPL:  classified.unc_bit = 5'(UNC_UNEXP_CPL);
        ERR_CPL_TIMEOUT:     classified.unc_bit = 5'(UNC_CPL_TIMEOUT);
        ERR_COMPLETER_ABORT: classified.unc_bit = 5'(UNC_COMPL_ABORT);
        default:             classified_valid = 1'b0;
      endcase
      classified.unsupported = (err_in[source].kind == ERR_UNSUPPORTED);
      // A poisoned request logged as unsupported still sets Detected Parity
      // Error (EP is header bit 22, and bit 6 marks a TLP with data)
      classified.poisoned = (err_in[source].kind == ERR_POISONED) ||
                            ((source == 0) && (err_in[source].kind == ERR_UNSUPPORTED) &&
                             err_in[source].header[22] && err_in[source].header[6]);
      // A UR completion sent for a non-posted request and an unexpected
      // completion are advisory non-fatal errors when their severity is
      // non-fatal. Only ingress reports requests.
      classified.advisory_case = (err_in[source].kind == ERR_UNEXPECTED_CPL) ||
                                 ((err_in[source].kind == ERR_UNSUPPORTED) && (source == 0) &&
                                  !is_posted(err_in[source].header[6], err_in[source].header[4:0]));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_valid_s1_q[source] <= 1'b0;
      end else begin
        err_valid_s1_q[source] <= classified_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (classified_valid) begin
        err_s1_q[source] <= classified;
      end
    end
  end

  // ===========================================================================
  // Stage 2: status, log and messages
  // ===========================================================================

  logic [ 31:0] unc_status_q;
  logic [ 31:0] unc_mask_q;
  logic [ 31:0] unc_severity_q;
  logic [ 31:0] cor_status_q;
  logic [ 31:0] cor_mask_q;
  logic [  4:0] first_error_q;
  logic [127:0] header_log_q;

  logic [ 31:0] unc_set;
  logic [ 31:0] cor_set;
  logic         log_update;
  logic [  4:0] log_first_error;
  logic [127:0] log_header;
  logic         msg_cor;
  logic         msg_nonfatal;
  logic         msg_fatal;
  logic [  1:0] status_valid;
  logic [  3:0] status_bits     [2];
  logic [  1:0] poisoned;
  logic [  1:0] signaled;
  logic         log_free;
  logic         fatal;
  logic         masked;
  logic         advisory;
  logic         unsupported;

  always_comb begin
    log_free        = !unc_status_q[first_error_q];
    unc_set         = '0;
    cor_set         = '0;
    log_update      = 1'b0;
    log_first_error = first_error_q;
    log_header      = header_log_q;
    msg_cor         = 1'b0;
    msg_nonfatal    = 1'b0;
    msg_fatal       = 1'b0;
    for (int source = 0; source < 2; source++) begin
      fatal                = unc_severity_q[err_s1_q[source].unc_bit];
      masked               = unc_mask_q[err_s1_q[source].unc_bit];
      advisory             = err_s1_q[source].advisory_case && !fatal;
      unsupported          = err_s1_q[source].unsupported;
      status_valid[source] = err_valid_s1_q[source];
      status_bits[source]  = '0;
      poisoned[source]     = err_valid_s1_q[source] && err_s1_q[source].poisoned;
      signaled[source]     = 1'b0;
      if (err_valid_s1_q[source]) begin
        unc_set[err_s1_q[source].unc_bit]    = 1'b1;
        status_bits[source][STA_UNSUPPORTED] = err_s1_q[source].unsupported;
        if (advisory) begin
          cor_set[COR_ADVISORY]                = 1'b1;
          status_bits[source][STA_CORRECTABLE] = 1'b1;
          if (!cor_mask_q[COR_ADVISORY] && cfg_aer_report_enable[STA_CORRECTABLE]) begin
            msg_cor = 1'b1;
          end
        end else begin
          status_bits[source][STA_FATAL]    = fatal;
          status_bits[source][STA_NONFATAL] = !fatal;
          if (!masked && !(unsupported && !cfg_aer_report_enable[STA_UNSUPPORTED])) begin
            signaled[source] = cfg_aer_serr_enable;
            if (fatal && (cfg_aer_report_enable[STA_FATAL] || cfg_aer_serr_enable)) begin
              msg_fatal = 1'b1;
            end
            if (!fatal && (cfg_aer_report_enable[STA_NONFATAL] || cfg_aer_serr_enable)) begin
              msg_nonfatal = 1'b1;
            end
          end
        end
        if (!masked && log_free) begin
          log_update      = 1'b1;
          log_first_error = err_s1_q[source].unc_bit;
          log_header      = err_s1_q[source].log;
          log_free        = 1'b0;
        end
      end
    end
  end

  assign aer_cfg_status_valid   = status_valid;
  assign aer_cfg_status_func[0] = err_s1_q[0].func;
  assign aer_cfg_status_func[1] = err_s1_q[1].func;
  assign aer_cfg_status_bits    = status_bits;
  assign aer_cfg_poisoned       = poisoned;
  assign aer_cfg_signaled       = signaled;
  assign aer_cfg_msg_cor        = msg_cor;
  assign aer_cfg_msg_nonfatal   = msg_nonfatal;
  assign aer_cfg_msg_fatal      = msg_fatal;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [31:0] write_mask;
  logic [31:0] write_bits;
  logic        write_unc_status;
  logic        write_unc_mask;
  logic        write_unc_severity;
  logic        write_cor_status;
  logic        write_cor_mask;

  assign write_mask = {
    {8{cfg_aer_byte_enable[3]}},
    {8{cfg_aer_byte_enable[2]}},
    {8{cfg_aer_byte_enable[1]}},
    {8{cfg_aer_byte_enable[0]}}
  };
  assign write_bits = cfg_aer_wdata & write_mask;

  assign write_unc_status = cfg_aer_write && (cfg_aer_dword == DW_UNC_STATUS);
  assign write_unc_mask = cfg_aer_write && (cfg_aer_dword == DW_UNC_MASK);
  assign write_unc_severity = cfg_aer_write && (cfg_aer_dword == DW_UNC_SEVER);
  assign write_cor_status = cfg_aer_write && (cfg_aer_dword == DW_COR_STATUS);
  assign write_cor_mask = cfg_aer_write && (cfg_aer_dword == DW_COR_MASK);

  // Sticky: cleared only by rst_n and hot reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unc_status_q   <= '0;
      unc_mask_q     <= '0;
      unc_severity_q <= UNC_SEVERITY_RST;
      cor_status_q   <= '0;
      cor_mask_q     <= COR_MASK_RST;
      first_error_q  <= '0;
      header_log_q   <= '0;
    end else if (cfg_aer_sticky_clear) begin
      unc_status_q   <= '0;
      unc_mask_q     <= '0;
      unc_severity_q <= UNC_SEVERITY_RST;
      cor_status_q   <= '0;
      cor_mask_q     <= COR_MASK_RST;
      first_error_q  <= '0;
      header_log_q   <= '0;
    end else begin
      unc_status_q <= ((unc_status_q & ~(write_unc_status ? write_bits : '0)) | unc_set) &
                      UNC_IMPLEMENTED;
      cor_status_q <= ((cor_status_q & ~(write_cor_status ? write_bits : '0)) | cor_set) &
                      COR_IMPLEMENTED;
      if (write_unc_mask) begin
        unc_mask_q <= ((unc_mask_q & ~write_mask) | write_bits) & UNC_IMPLEMENTED;
      end
      if (write_unc_severity) begin
        unc_severity_q <= ((unc_severity_q & ~write_mask) | write_bits) & UNC_IMPLEMENTED;
      end
      if (write_cor_mask) begin
        cor_mask_q <= ((cor_mask_q & ~write_mask) | write_bits) & COR_IMPLEMENTED;
      end
      if (log_update) begin
        first_error_q <= log_first_error;
        header_log_q  <= log_header;
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  always_comb begin
    case (cfg_aer_read_dword)
      DW_HEADER:     aer_cfg_rdata = AER_HEADER;
      DW_UNC_STATUS: aer_cfg_rdata = unc_status_q;
      DW_UNC_MASK:   aer_cfg_rdata = unc_mask_q;
      DW_UNC_SEVER:  aer_cfg_rdata = unc_severity_q;
      DW_COR_STATUS: aer_cfg_rdata = cor_status_q;
      DW_COR_MASK:   aer_cfg_rdata = cor_mask_q;
      DW_CAP_CTRL:   aer_cfg_rdata = {27'd0, first_error_q};
      DW_LOG_0:      aer_cfg_rdata = header_log_q[31:0];
      DW_LOG_1:      aer_cfg_rdata = header_log_q[63:32];
      DW_LOG_2:      aer_cfg_rdata = header_log_q[95:64];
      DW_LOG_3:      aer_cfg_rdata = header_log_q[127:96];
      default:       aer_cfg_rdata = '0;
    endcase
  end

endmodule
