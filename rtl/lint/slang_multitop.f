// =============================================================================
// rtl/lint/slang_multitop.f : waiver while no top level wires the units
// =============================================================================
// Without a top level every unit is linted as a top of its own, interface ports included.
--allow-toplevel-iface-ports
