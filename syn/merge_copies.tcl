# Merge the copies of repeated modules

# Filter the module list here, because a select that matches nothing
# returns its warning text instead of an empty list.
set modules [tee -q -s result.string select -list-mod *]

foreach base [env_var_or_empty TCE_MERGE_MODULES] {
  set copies [lsort -dictionary [lsearch -all -inline -glob $modules "$base\$*"]]
  if {[llength $copies] == 0} {
    continue
  }

  # Keep the first copy under the plain name and point every instance at it
  yosys rename [lindex $copies 0] $base
  foreach copy $copies {
    chtype -map $copy $base
  }

  # Keep it a module so that it is mapped once in a flat run. A
  # hierarchical run keeps it by its size instead, because keep_hierarchy
  # -min_cost does not look into a module that is already kept, and every
  # submodule of a kept one would be flattened into it.
  if {[env_var_or_empty SYNTH_HIERARCHICAL] != 1} {
    setattr -mod -set keep_hierarchy 1 $base
  }
  puts "merge: $base from [llength $copies] copies"
}

# Drop the copies that are no longer instantiated
hierarchy -top $::env(DESIGN_NAME)
