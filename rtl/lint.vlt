`verilator_config

// wide records
// replication of zero into a wide packed record exceeds the replication limit by design
lint_off -rule WIDTHCONCAT -file "*" -match "Replication of more that --replication-limit*"

// shared packages
// every unit imports the packages whole, so each instance leaves most constants unread
lint_off -rule UNUSEDPARAM -file "*/pkg/nt_*pkg.sv"

// buffer admission
// the unit takes the whole configuration record and reads only the buffer thresholds
lint_off -rule UNUSEDSIGNAL -file "*/buf/nt_buf_admit.sv" -match "*'cfg'*"

// host port
// the port takes its whole configuration record and reads only the frame limit
lint_off -rule UNUSEDSIGNAL -file "*/host/nt_host_port.sv" -match "*'cfg'*"

// verdict record
// the buffer reads only the channel and the enqueue flag; the copy count and reason serve the checkers
lint_off -rule UNUSEDSIGNAL -file "*/if/nt_verdict_if.sv" -match "*'result'*"

// four-port build
// records sized for nine destinations leave the fields of ports 4 to 7 unread
lint_off -rule UNUSEDSIGNAL -file "*/if/nt_enq_if.sv" -match "*'tclass'*"

// stream identification
// the key and command-word helpers take whole keys and data words and read only some fields
lint_off -rule UNUSEDSIGNAL -file "*/streamid/nt_stream_id_pkg.sv" -match "*function variable*"

// request queue
// a queue of three entries has a two-bit count, so its range assertions are constant in that build
lint_off -rule CMPCONST -file "*/check/nt_fifo_check.sv" -match "*Comparison is constant*"
lint_off -rule CMPCONST -file "*/check/nt_ingress_check.sv" -match "*Comparison is constant*"
