# Canonicalize hook of the flow: merge identical module copies left by
# read_slang --keep-hierarchy (syn/dedup.py), then reload the design.
set mrd_raw $::env(OBJECTS_DIR)/hier_raw.rtlil
set mrd_dedup $::env(OBJECTS_DIR)/hier_dedup.rtlil
write_rtlil $mrd_raw
exec $::env(PYTHON_EXE) $::env(MRD_ROOT)/syn/dedup.py $mrd_raw $mrd_dedup \
  $::env(REPORTS_DIR)/synth_modules.tsv $::env(DESIGN_NAME) >@ stdout
design -reset
read_rtlil $mrd_dedup
hierarchy -check -top $::env(DESIGN_NAME)
file delete $mrd_raw
