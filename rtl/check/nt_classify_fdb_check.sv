module nt_classify_fdb_check
  import nt_pkg::*;
  import nt_classify_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     clearing,
    input logic     write,
    input fdb_set_t write_data
);

  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < FDB_WAYS; first++) begin
      for (int second = first + 1; second < FDB_WAYS; second++) begin
        if (write_data[first].valid && write_data[second].valid &&
            write_data[first].vid == write_data[second].vid &&
            write_data[first].mac == write_data[second].mac) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  one_entry_a_key :
  assert property (@(posedge clk) disable iff (!rst_n) write && !clearing |-> !duplicate)
  else $error("MAC table write holds one key twice in a set");

endmodule
