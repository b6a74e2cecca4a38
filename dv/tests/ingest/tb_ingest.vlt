`verilator_config

// The bench reads when each port accepts the beat at the front of its input
// buffer, which the block's ports do not show.
public_flat_rd -module "hmd_ingest_port" -var "take"

// It also reads whether the gate's register holds a beat, which the port's
// TREADY hold waits for.
public_flat_rd -module "hmd_ce_gate" -var "out_valid_reg"

// Keep the unit and its ports inlined, so that the signal keeps its flat
// name in every build, the coverage build included
inline -module "hmd_ingest"
inline -module "hmd_ingest_port"
inline -module "hmd_ce_gate"
