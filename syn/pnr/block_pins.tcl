# ============================================================================
# block_pins.tcl : pin sides of the small top's hard macros
# ============================================================================
# The key store faces the transmit GCM on its left and the receive GCM on its
# right in the small top. Each key port bus takes one side, in the same bit
# order on both blocks, so the wires between them run straight across the
# channel. The other pins face the top's logic above.

# ----------------------------------------------------------------------------
# Port lists
# ----------------------------------------------------------------------------
proc block_pin_bits {prefix} {
  set names {}
  foreach bterm [[ord::get_db_block] getBTerms] {
    lappend names [$bterm getName]
  }
  set bits {}
  foreach bus {rk_rd_data h_rd_data rk_rd_en rk_rd_key h_rd_en h_rd_key gap_req gap_grant} {
    set indexed {}
    foreach name $names {
      if {[regexp "^${prefix}${bus}(\\\[(\[0-9\]+)\\\])?\$" $name -> whole index]} {
        if {$index eq ""} {
          set index 0
        }
        lappend indexed [list $index $name]
      }
    }
    foreach entry [lsort -integer -index 0 $indexed] {
      lappend bits [lindex $entry 1]
    }
  }
  return $bits
}

proc block_other_pins {key_bits} {
  set keys [dict create]
  foreach name $key_bits {
    dict set keys $name 1
  }
  set other {}
  foreach bterm [[ord::get_db_block] getBTerms] {
    set name [$bterm getName]
    if {![dict exists $keys $name] && [$bterm getSigType] ni {POWER GROUND}} {
      lappend other $name
    }
  }
  return $other
}

# The bits of a group go up the edge in list order, on a left edge as on a
# right one. Each group fills the same span of its edge on every block, so
# the pins of the two blocks line up across the channel.
proc block_side {bits side} {
  set_io_pin_constraint -pin_names $bits -region $side:40-334 -group -order
}

# ----------------------------------------------------------------------------
# Sides
# ----------------------------------------------------------------------------
switch -- $::env(DESIGN_NICKNAME) {
  gcm {
    set key_bits [block_pin_bits ks_]
    block_side $key_bits right
  }
  gcm_rx {
    set key_bits [block_pin_bits ks_]
    block_side $key_bits left
  }
  key_store_small {
    set tx_bits [block_pin_bits tx_ks_]
    set rx_bits [block_pin_bits rx_ks_]
    block_side $tx_bits left
    block_side $rx_bits right
    set key_bits [concat $tx_bits $rx_bits]
  }
}

if {[info exists key_bits]} {
  set_io_pin_constraint -pin_names [block_other_pins $key_bits] -region top:*
}
