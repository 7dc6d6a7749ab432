proc sort_by_name { insts } {
  return [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $insts]
}

proc row_site { block } {
  return [lindex [[lindex [$block getRows] 0] getSite] 0]
}

proc place_block { inst x y dbu } {
  log_cmd place_macro -macro_name [$inst getName] \
    -location [list [expr { double($x) / $dbu }] [expr { double($y) / $dbu }]] -orientation R0
}
