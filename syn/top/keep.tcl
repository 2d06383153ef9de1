# ============================================================================
# keep.tcl: keep every block module as its own hierarchy
# ============================================================================

# Every module and every parameter set of a shared module is mapped once,
# in its own ABC run. ABC's choice pass (dch) slows down far faster than the
# logic grows, most of all on SECDED trees, and a flattened shadow unit
# never finished mapping. The timing run also needs the rows as modules to
# replace them by their extracted model.
setattr -mod -set keep_hierarchy 1 dw_* {$paramod*dw_*}

# RAM wrappers are flattened into their users, so that the write clock
# inverter and the macros sit in the module that uses the RAM.
setattr -mod -unset keep_hierarchy dw_ram_* dw_asap7_* {$paramod*dw_ram_*} {$paramod*dw_asap7_*}

# The column storage of the array stages has no clock inverter and stays a
# module of its own, so that the statistics give its area apart.
setattr -mod -set keep_hierarchy 1 dw_ram_col {$paramod*dw_ram_col*}
