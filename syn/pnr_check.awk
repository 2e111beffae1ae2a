# Pass or fail a layout on its report lines

function number(text) {
  return text ~ /^[-+]?[0-9]+(\.[0-9]+)?$/
}

/^pnr: routed nets / {
  if (number($4) && number($6)) {
    routed = $4 + 0
    signal = $6 + 0
    nets_read = 1
  }
}

/^pnr: DRC violations / {
  if (number($4)) {
    drc = $4 + 0
    drc_read = 1
  }
}

/^pnr: (WC|BC) worst setup slack / {
  sub(/,$/, "", $7)
  if (number($6) && number($11)) {
    setup[$2] = $6 + 0
    hold[$2] = $11 + 0
  }
}

# Check every figure, and fail on one that was not read
END {
  failed = 0
  if (!nets_read) {
    print "pnr check: FAIL, no routed net count"
    failed = 1
  } else if (signal == 0 || routed != signal) {
    printf "pnr check: FAIL, %d of %d signal nets routed\n", routed, signal
    failed = 1
  }
  if (!drc_read) {
    print "pnr check: FAIL, no DRC count"
    failed = 1
  } else if (drc != 0) {
    printf "pnr check: FAIL, %d DRC violations\n", drc
    failed = 1
  }
  split("WC BC", corners, " ")
  for (i = 1; i <= 2; i++) {
    corner = corners[i]
    if (!(corner in setup)) {
      printf "pnr check: FAIL, no %s slack\n", corner
      failed = 1
      continue
    }
    if (setup[corner] < 0) {
      printf "pnr check: FAIL, %s setup slack %.1f ps\n", corner, setup[corner]
      failed = 1
    }
    if (hold[corner] < 0) {
      printf "pnr check: FAIL, %s hold slack %.1f ps\n", corner, hold[corner]
      failed = 1
    }
  }
  if (!failed) {
    print "pnr check: PASS, every net routed, no DRC violation, no negative slack at WC or BC"
  }
  exit failed
}
