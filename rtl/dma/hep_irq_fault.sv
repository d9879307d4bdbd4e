// =============================================================================
// hep_irq_fault.sv : PF fault queue registers and record writer
// =============================================================================

module hep_irq_fault
  import hep_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    pf_reset,
  input  logic                    pf_quiesce,
  input  logic                    pf_master,
  input  logic                    xlate_irq_fault_valid,
  input  fault_rec_t              xlate_irq_fault,
  output logic                    irq_xlate_fault_ready,
  input  logic                    fq_reg_write,
  input  reg_req_t                mmio_reg_req,
  input  logic       [       7:0] read_offset,
  output logic       [      63:0] read_data,
  output logic                    fault_request,
  input  logic                    fault_withdraw,
  input  logic                    fault_sent,
  output logic                    fq_writing_q,
  output logic       [ADDR_W-1:0] fq_address_q,
  output fault_rec_t              fq_record_q
);

  localparam int FQ_INDEX_W = 12;
  localparam int FQ_SIZE_LOG_MIN = 4;
  localparam int FQ_SIZE_LOG_MAX = 12;

  localparam logic [7:0] FQ_REG_BASE = 8'h00;
  localparam logic [7:0] FQ_REG_CTRL = 8'h08;
  localparam logic [7:0] FQ_REG_HEAD = 8'h10;
  localparam logic [7:0] FQ_REG_TAIL = 8'h18;
  localparam logic [7:0] FQ_REG_STATUS = 8'h20;

  logic [PHYS_ADDR_W-1:PAGE_SHIFT] fq_base_q;
  logic [                     3:0] fq_size_log_q;
  logic                            fq_enable_q;
  logic [          FQ_INDEX_W-1:0] fq_head_q;
  logic [          FQ_INDEX_W-1:0] fq_tail_q;
  logic                            fq_overflow_q;
  logic [                    31:0] fq_dropped_q;
  logic [          FQ_INDEX_W-1:0] fq_size_mask;
  logic                            fq_full;

  always_comb begin
    logic [3:0] size_log;
    size_log = fq_size_log_q;
    if (size_log < 4'(FQ_SIZE_LOG_MIN)) size_log = 4'(FQ_SIZE_LOG_MIN);
    if (size_log > 4'(FQ_SIZE_LOG_MAX)) size_log = 4'(FQ_SIZE_LOG_MAX);
    fq_size_mask = FQ_INDEX_W'((1 << size_log) - 1);
  end

  assign fq_full = ((fq_tail_q + 1'b1) & fq_size_mask) == (fq_head_q & fq_size_mask);

  // A record is taken when the writer is idle. A record that finds the queue
  // full or disabled, or the PF without Bus Master Enable, is dropped at once
  // and counted.
  // Quiesce and reset hold records back from the next cycle on, so that no
  // path runs from the function controls to the ready output. A record taken
  // in the first cycle of a reset is discarded with the queue.
  logic fq_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_blocked_q <= 1'b0;
    end else begin
      fq_blocked_q <= pf_quiesce || pf_reset;
    end
  end

  assign irq_xlate_fault_ready = !fq_writing_q && !fq_blocked_q;
  assign fault_request         = fq_writing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_base_q     <= '0;
      fq_size_log_q <= '0;
      fq_enable_q   <= 1'b0;
      fq_head_q     <= '0;
      fq_tail_q     <= '0;
      fq_overflow_q <= 1'b0;
      fq_dropped_q  <= '0;
      fq_writing_q  <= 1'b0;
    end else if (pf_reset) begin
      fq_base_q     <= '0;
      fq_size_log_q <= '0;
      fq_enable_q   <= 1'b0;
      fq_head_q     <= '0;
      fq_tail_q     <= '0;
      fq_overflow_q <= 1'b0;
      fq_dropped_q  <= '0;
      fq_writing_q  <= 1'b0;
    end else begin
      if (fq_reg_write) begin
        case (mmio_reg_req.offset[7:0])
          FQ_REG_BASE: begin
            if (&mmio_reg_req.byte_enable[3:0]) begin
              fq_base_q[31:PAGE_SHIFT] <= mmio_reg_req.wdata[31:PAGE_SHIFT];
            end
            if (&mmio_reg_req.byte_enable[7:4]) begin
              fq_base_q[PHYS_ADDR_W-1:32] <= mmio_reg_req.wdata[PHYS_ADDR_W-1:32];
            end
          end
          FQ_REG_CTRL: begin
            if (mmio_reg_req.byte_enable[0]) fq_size_log_q <= mmio_reg_req.wdata[3:0];
            if (mmio_reg_req.byte_enable[1]) fq_enable_q <= mmio_reg_req.wdata[8];
          end
          FQ_REG_HEAD: begin
            if (|mmio_reg_req.byte_enable[1:0]) fq_head_q <= mmio_reg_req.wdata[FQ_INDEX_W-1:0];
          end
          FQ_REG_STATUS: begin
            if (mmio_reg_req.byte_enable[0] && mmio_reg_req.wdata[0]) fq_overflow_q <= 1'b0;
          end
          default: ;
        endcase
      end

      if (xlate_irq_fault_valid && irq_xlate_fault_ready) begin
        if (!fq_enable_q || fq_full || !pf_master) begin
          fq_overflow_q <= 1'b1;
          fq_dropped_q  <= fq_dropped_q + 1'b1;
        end else begin
          fq_writing_q <= 1'b1;
        end
      end

      // Taken, but Bus Master Enable fell before egress saw the record
      if (fault_withdraw) begin
        fq_writing_q  <= 1'b0;
        fq_overflow_q <= 1'b1;
        fq_dropped_q  <= fq_dropped_q + 1'b1;
      end

      // The tail moves only once egress has accepted the record
      if (fault_sent) begin
        fq_writing_q <= 1'b0;
        fq_tail_q    <= (fq_tail_q + 1'b1) & fq_size_mask;
      end
    end
  end

  // Record address computed when the record is taken, off the egress path
  always_ff @(posedge clk) begin
    if (xlate_irq_fault_valid && irq_xlate_fault_ready) begin
      fq_record_q  <= xlate_irq_fault;
      fq_address_q <= ADDR_W'({fq_base_q, {PAGE_SHIFT{1'b0}}}) + ADDR_W'({fq_tail_q, 4'b0000});
    end
  end

  // Register read
  always_comb begin
    read_data = '0;
    case (read_offset)
      FQ_REG_BASE:   read_data[PHYS_ADDR_W-1:0] = {fq_base_q, {PAGE_SHIFT{1'b0}}};
      FQ_REG_CTRL:   read_data[8:0] = {fq_enable_q, 4'b0000, fq_size_log_q};
      FQ_REG_HEAD:   read_data[FQ_INDEX_W-1:0] = fq_head_q;
      FQ_REG_TAIL:   read_data[FQ_INDEX_W-1:0] = fq_tail_q;
      FQ_REG_STATUS: read_data = {fq_dropped_q, 31'b0, fq_overflow_q};
      default:       read_data = '0;
    endcase
  end

endmodule
