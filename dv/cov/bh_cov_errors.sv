// =============================================================================
// bh_cov_errors.sv : error types reaching the error log
// =============================================================================

module bh_cov_errors
  import bh_pkg::*;
#(
    parameter int SOURCES = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  SOURCES-1:0] valid,
    input logic [ERR_TYPES-1:0] type_mask[SOURCES]
);

  covergroup cg_error with function sample (int kind);
    cp_type: coverpoint kind {
      bins bad_request = {ERR_BAD_REQUEST};
      bins non_rnf_caching = {ERR_NON_RNF_CACHING};
      bins no_grant = {ERR_NO_GRANT};
      bins stray_pcrd = {ERR_STRAY_PCRD};
      bins unknown_dbid = {ERR_UNKNOWN_DBID};
      bins req_data_check = {ERR_REQ_DATA_CHECK};
      bins mem_data_check = {ERR_MEM_DATA_CHECK};
      bins mem_write = {ERR_MEM_WRITE};
      bins link_protocol = {ERR_LINK_PROTOCOL};
    }
  endgroup

  cg_error error_cov = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (valid[source]) begin
          for (int kind = 1; kind < ERR_TYPES; kind++) begin
            if (type_mask[source][kind]) error_cov.sample(kind);
          end
        end
      end
    end
  end

endmodule
