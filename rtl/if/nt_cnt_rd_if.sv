interface nt_cnt_rd_if;
  logic        req_valid;
  logic        req_ready;
  logic [15:0] req_index;
  logic        rsp_valid;
  logic [63:0] rsp_data;

  modport client(output req_valid, req_index, input req_ready, rsp_valid, rsp_data);
  modport server(input req_valid, req_index, output req_ready, rsp_valid, rsp_data);
  modport monitor(input req_valid, req_ready, req_index, rsp_valid, rsp_data);
endinterface
