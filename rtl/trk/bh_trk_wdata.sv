// =============================================================================
// bh_trk_wdata.sv : CopyBack outcome when the write data arrives
// =============================================================================

module bh_trk_wdata
  import bh_pkg::*;
  import bh_trk_pkg::*;
#(
    parameter int NUM_RNF = 64,
    parameter int RNF_W   = $clog2(NUM_RNF)
) (
    input req_class_e                cls,
    // Only some request fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input req_info_t                 info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ RESP_W-1:0] resp,
    input dat_opcode_e               opcode,
    input logic                      listed,
    input logic        [NUM_RNF-1:0] presence,
    input logic                      owner_valid,
    input logic        [  RNF_W-1:0] owner,
    input logic                      dirty,

    output flags_t               flags,
    output logic                 e_write,
    output logic                 e_valid,
    output logic   [NUM_RNF-1:0] e_presence,
    output logic                 e_owner_valid,
    output logic   [  RNF_W-1:0] e_owner,
    output logic                 e_dirty
);

  logic [  RNF_W-1:0] requester;
  logic [NUM_RNF-1:0] requester_bit;
  logic [NUM_RNF-1:0] others;
  logic               own_owner;
  logic               keep;

  assign requester = RNF_W'(info.src_id);
  assign requester_bit = NUM_RNF'(1) << requester;
  assign others = presence & ~requester_bit;
  assign own_owner = owner_valid && (owner == requester);

  // Data in state I, or from a requester the filter does not list, is dropped
  assign keep = (cls == CLS_COPY_BACK) && (opcode == DAT_COPY_BACK_WR_DATA) && listed
      && (resp[1:0] != RESP_I[1:0]);

  always_comb begin
    flags         = FLAGS_NONE;
    e_write       = 1'b0;
    e_valid       = 1'b1;
    e_presence    = presence;
    e_owner_valid = owner_valid;
    e_owner       = owner;
    e_dirty       = dirty;

    if (keep) begin
      e_write  = 1'b1;
      flags.up = 1'b1;
      case (info.opcode)
        REQ_WRITE_CLEAN_FULL: begin
          flags.mem_wr = resp_pass_dirty(resp);
          if (resp == RESP_UD_PD || resp == RESP_UC) begin
            e_owner_valid = 1'b1;
            e_owner       = requester;
            e_dirty       = 1'b0;
          end else begin
            e_owner_valid = 1'b0;
            e_dirty       = 1'b0;
          end
        end
        default: begin
          flags.mem_wr  = (info.opcode == REQ_WRITE_BACK_FULL) && resp_pass_dirty(resp);
          e_presence    = others;
          e_valid       = (others != '0);
          e_owner_valid = owner_valid && !own_owner;
          e_dirty       = owner_valid && !own_owner && dirty;
        end
      endcase
    end
  end

endmodule
