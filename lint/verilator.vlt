`verilator_config

// The op travels whole down the pipeline, and the publisher reads only its
// header fields, so the quote bits end unused at the result interface.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gz_result_if.sv" -match "*'op'*"


