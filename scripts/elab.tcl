# =============================================================================
# elab.tcl : Yosys elaboration with latch, loop, driver and memory checks
# =============================================================================
set rtl $::env(RTL)
set top $::env(TOP)

# Read and elaborate
yosys read_slang -I$rtl -F $rtl/$top.f --top $top
yosys hierarchy -check -top $top
yosys proc

# Latches left by proc
yosys log "ELAB-SECTION latches"
yosys select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys log "ELAB-SECTION-END latches"
yosys log "ELAB-SECTION latch-detail"
yosys dump t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys log "ELAB-SECTION-END latch-detail"

# Loops and drivers, across unit boundaries
yosys flatten
yosys log "ELAB-SECTION check"
yosys check
yosys log "ELAB-SECTION-END check"

# Inferred memories
yosys memory_collect
yosys log "ELAB-SECTION memories"
yosys select -list t:\$mem r:WR_PORTS>0 %i t:\$mem_v2 r:WR_PORTS>0 %i
yosys log "ELAB-SECTION-END memories"

# Case tables become read-only memories in the frontend, so they are listed
# apart and are not storage.
yosys log "ELAB-SECTION roms"
yosys select -count t:\$mem_v2 r:WR_PORTS=0 %i
yosys log "ELAB-SECTION-END roms"
