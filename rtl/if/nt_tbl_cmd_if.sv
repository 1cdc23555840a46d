interface nt_tbl_cmd_if;
  import nt_pkg::*;

  logic                              req_valid;
  logic                              req_ready;
  tbl_id_e                           req_table;
  tbl_op_e                           req_op;
  logic    [15:0]                    req_index;
  logic    [TBL_DATA_WORDS-1:0][31:0] req_data;

  logic                              rsp_valid;
  tbl_status_e                       rsp_status;
  logic    [15:0]                    rsp_index;
  logic    [TBL_DATA_WORDS-1:0][31:0] rsp_data;

  modport client(
      output req_valid, req_table, req_op, req_index, req_data,
      input req_ready, rsp_valid, rsp_status, rsp_index, rsp_data
  );
  modport server(
      input req_valid, req_table, req_op, req_index, req_data,
      output req_ready, rsp_valid, rsp_status, rsp_index, rsp_data
  );
  modport monitor(
      input req_valid, req_ready, req_table, req_op, req_index, req_data,
      rsp_valid, rsp_status, rsp_index, rsp_data
  );
endinterface
