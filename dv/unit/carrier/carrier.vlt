`verilator_config
// ============================================================================
// carrier.vlt
// Model build settings of the carrier unit testbenches
// ============================================================================

// Keep the many per-symbol instances as shared classes, so the model builds quickly
no_inline -module "bmj_bps_dist"
no_inline -module "bmj_bps_argmin"
no_inline -module "bmj_foe_rotate"
no_inline -module "bmj_foe_sincos"
