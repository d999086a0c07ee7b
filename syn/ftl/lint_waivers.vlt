`verilator_config
// The macro models are simulation stand-ins; their array is read and written whole words only
lint_off -rule UNUSEDSIGNAL -file "*dv/models/*"
