// idn_seq_step: step lists of the channel sequencer's bus jobs.
// Function: gives the step (kind and opcode table entry) at a step index of a bus job:
//   operation start per operation kind, status poll, data output, channel reset, and the
//   one-command cache read end (3Fh). Plane loops jump back to the
//   plane body; the bus engine chooses the plane and cache confirm opcodes.
// Latency: combinational.
// Handshakes: none.
module idn_seq_step (
    input  idn_chan_pkg::idn_chan_job_e        jk_i,
    input  idn_pkg::idn_nop_e                  kind_i,
    input  logic                               c3f_i,
    input  logic                         [4:0] step_i,
    output idn_chan_pkg::idn_chan_step_t       step_o
);

  import idn_pkg::*;
  import idn_chan_pkg::*;


  function automatic idn_chan_step_t step_of(idn_chan_job_e jk, idn_nop_e kind, logic [4:0] s);
    idn_chan_step_t r;
    r = '{st: ST_END, opt: IDN_OPT_RESET};
    unique case (jk)
      CH_JOB_START: begin
        unique case (kind)
          IDN_NOP_READ: begin
            unique case (s)
              5'd0:    r = '{st: ST_SCAN, opt: IDN_OPT_READ_1};
              5'd1:    r = '{st: ST_CMD, opt: IDN_OPT_READ_1};
              5'd2:    r = '{st: ST_COL0, opt: IDN_OPT_READ_1};
              5'd3:    r = '{st: ST_COL1, opt: IDN_OPT_READ_1};
              5'd4:    r = '{st: ST_ROW0, opt: IDN_OPT_READ_1};
              5'd5:    r = '{st: ST_ROW1, opt: IDN_OPT_READ_1};
              5'd6:    r = '{st: ST_ROW2, opt: IDN_OPT_READ_1};
              5'd7:    r = '{st: ST_CONFIRM, opt: IDN_OPT_READ_2};
              5'd8:    r = '{st: ST_PLANE, opt: IDN_OPT_READ_1};
              default: r = '{st: ST_END, opt: IDN_OPT_READ_1};
            endcase
          end
          IDN_NOP_PROGRAM: begin
            unique case (s)
              5'd0:    r = '{st: ST_SCAN, opt: IDN_OPT_PROG_1};
              5'd1:    r = '{st: ST_CMD, opt: IDN_OPT_PROG_1};
              5'd2:    r = '{st: ST_COL0, opt: IDN_OPT_PROG_1};
              5'd3:    r = '{st: ST_COL1, opt: IDN_OPT_PROG_1};
              5'd4:    r = '{st: ST_ROW0, opt: IDN_OPT_PROG_1};
              5'd5:    r = '{st: ST_ROW1, opt: IDN_OPT_PROG_1};
              5'd6:    r = '{st: ST_ROW2, opt: IDN_OPT_PROG_1};
              5'd7:    r = '{st: ST_DIN_TX, opt: IDN_OPT_PROG_1};
              5'd8:    r = '{st: ST_CONFIRM, opt: IDN_OPT_PROG_2};
              5'd9:    r = '{st: ST_PLANE, opt: IDN_OPT_PROG_1};
              default: r = '{st: ST_END, opt: IDN_OPT_PROG_1};
            endcase
          end
          IDN_NOP_ERASE: begin
            unique case (s)
              5'd0:    r = '{st: ST_CMD, opt: IDN_OPT_ERASE_1};
              5'd1:    r = '{st: ST_ROW0, opt: IDN_OPT_ERASE_1};
              5'd2:    r = '{st: ST_ROW1, opt: IDN_OPT_ERASE_1};
              5'd3:    r = '{st: ST_ROW2, opt: IDN_OPT_ERASE_1};
              5'd4:    r = '{st: ST_PLANE_NW, opt: IDN_OPT_ERASE_1};
              5'd5:    r = '{st: ST_CMD, opt: IDN_OPT_ERASE_2};
              default: r = '{st: ST_END, opt: IDN_OPT_ERASE_2};
            endcase
          end
          IDN_NOP_RESET: begin
            if (s == 5'd0) r = '{st: ST_CMD, opt: IDN_OPT_RESET};
          end
          IDN_NOP_READ_ID: begin
            unique case (s)
              5'd0:    r = '{st: ST_CMD, opt: IDN_OPT_READ_ID};
              5'd1:    r = '{st: ST_FADDR, opt: IDN_OPT_READ_ID};
              5'd2:    r = '{st: ST_DOUT_SEQ, opt: IDN_OPT_READ_ID};
              default: r = '{st: ST_END, opt: IDN_OPT_READ_ID};
            endcase
          end
          IDN_NOP_READ_STATUS: begin
            unique case (s)
              5'd0:    r = '{st: ST_CMD, opt: IDN_OPT_READ_STATUS};
              5'd1:    r = '{st: ST_DOUT_SEQ, opt: IDN_OPT_READ_STATUS};
              default: r = '{st: ST_END, opt: IDN_OPT_READ_STATUS};
            endcase
          end
          IDN_NOP_SET_FEAT: begin
            unique case (s)
              5'd0:    r = '{st: ST_CMD, opt: IDN_OPT_SET_FEAT};
              5'd1:    r = '{st: ST_FADDR, opt: IDN_OPT_SET_FEAT};
              5'd2:    r = '{st: ST_DIN_FEAT, opt: IDN_OPT_SET_FEAT};
              default: r = '{st: ST_END, opt: IDN_OPT_SET_FEAT};
            endcase
          end
          IDN_NOP_GET_FEAT: begin
            unique case (s)
              5'd0:    r = '{st: ST_CMD, opt: IDN_OPT_GET_FEAT};
              5'd1:    r = '{st: ST_FADDR, opt: IDN_OPT_GET_FEAT};
              default: r = '{st: ST_END, opt: IDN_OPT_GET_FEAT};
            endcase
          end
          IDN_NOP_SUSPEND: begin
            if (s == 5'd0) r = '{st: ST_CMD, opt: IDN_OPT_SUSPEND};
          end
          IDN_NOP_RESUME: begin
            if (s == 5'd0) r = '{st: ST_CMD, opt: IDN_OPT_RESUME};
          end
          default: r = '{st: ST_END, opt: IDN_OPT_RESET};
        endcase
      end
      CH_JOB_POLL: begin
        unique case (s)
          5'd0:    r = '{st: ST_CMD, opt: IDN_OPT_READ_STAT_EN};
          5'd1:    r = '{st: ST_ROW0, opt: IDN_OPT_READ_STAT_EN};
          5'd2:    r = '{st: ST_ROW1, opt: IDN_OPT_READ_STAT_EN};
          5'd3:    r = '{st: ST_ROW2, opt: IDN_OPT_READ_STAT_EN};
          5'd4:    r = '{st: ST_DOUT_SEQ, opt: IDN_OPT_READ_STAT_EN};
          default: r = '{st: ST_END, opt: IDN_OPT_READ_STAT_EN};
        endcase
      end
      CH_JOB_XFER: begin
        if (s == 5'd0) begin
          r = (kind == IDN_NOP_READ) ?
          '{st: ST_RUNS, opt: IDN_OPT_CHG_COL_1}
          :
          '{st: ST_DOUT_SEQ, opt: IDN_OPT_GET_FEAT};
        end
      end
      CH_JOB_RESET: begin
        if (s == 5'd0) r = '{st: ST_CMD, opt: IDN_OPT_RESET};
      end
      default: r = '{st: ST_END, opt: IDN_OPT_RESET};
    endcase
    return r;
  endfunction

  always_comb begin
    step_o = step_of(jk_i, kind_i, step_i);
    // The cache read end is a start job of one command.
    if ((jk_i == CH_JOB_START) && c3f_i) begin
      step_o = (step_i == 5'd0) ?
      '{st: ST_CMD, opt: IDN_OPT_CACHE_END}
      :
      '{st: ST_END, opt: IDN_OPT_CACHE_END};
    end
  end

endmodule
