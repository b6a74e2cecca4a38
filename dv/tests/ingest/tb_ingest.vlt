`verilator_config

// The bench reads when each port accepts the beat at the front of its input
// buffer, which the block's ports do not show.
public_flat_rd -module "hmd_ingest_port" -var "take"

// Keep the unit and its ports inlined, so that the signal keeps its flat
// name in every build, the coverage build included
inline -module "hmd_ingest"
inline -module "hmd_ingest_port"
