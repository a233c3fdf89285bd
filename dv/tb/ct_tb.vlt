`verilator_config

// The bus-functional models and monitors are behavioural. They keep their own state in blocking
// assignments inside the clocked process, and only what drives the switch is non-blocking.
lint_off -rule BLKSEQ -file "*dv/tb/ct_tb_*"

// Every MAC model stamps the cycle of its last beat here. All writers of one cycle store the
// same value, so their order does not matter.
lint_off -rule MULTIDRIVENPROC -file "*dv/tb/ct_tb_*" -match "*'last_activity'"

// Frame records are filled and read through class handles, which lint does not follow.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/ct_tb_pkg.sv" -match "Signal is not*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/ct_tb_tx_event.svh" -match "Signal is not*"

// The frame record class belongs to the package that builds and checks the frames.
lint_off -rule DECLFILENAME -file "*dv/tb/ct_tb_pkg.sv" -match "*CLASS name: 'ct_tb_frame'"

// Port numbers and loop indices are int and select only a few bits, and table data words are
// wider than the entry a test reads back.
lint_off -rule UNUSEDSIGNAL -file "*dv/t*" -match "Bits of function variable are not used*"

// The slot and data outputs of a table command are required arguments that a caller may not need.
lint_off -rule UNUSEDSIGNAL -file "*dv/t*" -match "Function variable is not used: 'slot'"
lint_off -rule UNUSEDSIGNAL -file "*dv/t*" -match "Function variable is not used: 'response'"

// The stream counter task checks the words it reads, and a test may call it for that check alone.
lint_off -rule UNUSEDSIGNAL -file "*dv/t*" -match "Function variable is not used: 'words'"

// The edit binding test checks the frames its stream entries edit, not the insert status.
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/ct_test_commit_edit_binding.sv" -match "Function variable is not used: 'status'"

// The test class is declared where the registration list is included.
lint_off -rule DECLFILENAME -file "*dv/tb/ct_tb_top.sv" -match "*CLASS name: 'ct_tb_tests'"
