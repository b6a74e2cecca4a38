// Lint waivers
// Every waiver has a comment above it that gives its reason.

`verilator_config

// The top level carries group and port progress pulses that only the bound
// top-level checker reads, to check token counts across units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hmd_top.v" -match "*ce_group_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hmd_top.v" -match "*_job_done_ctx*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hmd_top.v" -match "*gram_*drop*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hmd_top.v" -match "*bld_group_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hmd_top.v" -match "*app_group_*"
