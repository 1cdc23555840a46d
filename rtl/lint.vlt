`verilator_config

// wide records
// replication of zero into a wide packed record exceeds the replication limit by design
lint_off -rule WIDTHCONCAT -file "*" -match "Replication of more that --replication-limit*"

// shared packages
// every unit imports the packages whole, so each instance leaves most constants unread
lint_off -rule UNUSEDPARAM -file "*/pkg/nt_*pkg.sv"

// units still stubbed
// a stub drives its outputs constant and reads no input; delete the unit's line when it lands

// interface fields that no stub reads yet; delete once every unit has landed
lint_off -rule UNUSEDSIGNAL -file "*/if/nt_*_if.sv"

// buffer admission
// the unit takes the whole configuration record and reads only the buffer thresholds
lint_off -rule UNUSEDSIGNAL -file "*/buf/nt_buf_admit.sv" -match "*'cfg'*"
