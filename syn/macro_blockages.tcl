# Macro blockages cut back to MACRO_BLOCKAGE_HALO

# The macro placer spaces the macros by MACRO_PLACE_HALO and marks that whole
# halo as a placement blockage, which clock tree synthesis avoids too. We keep
# only a narrow band blocked next to each macro, so that the channels between
# macros can hold the clock buffers for the RAM clock pins.
set block [ord::get_db_block]
set margin [ord::microns_to_dbu $::env(MACRO_BLOCKAGE_HALO)]
set core [$block getCoreArea]

foreach blockage [$block getBlockages] {
  odb::dbBlockage_destroy $blockage
}

foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  set blockage [odb::dbBlockage_create $block \
    [expr { max([$box xMin] - $margin, [$core xMin]) }] \
    [expr { max([$box yMin] - $margin, [$core yMin]) }] \
    [expr { min([$box xMax] + $margin, [$core xMax]) }] \
    [expr { min([$box yMax] + $margin, [$core yMax]) }]]
  $blockage setSoft
}
puts "Macro blockages: [llength [$block getBlockages]] with a margin of $::env(MACRO_BLOCKAGE_HALO) um"
