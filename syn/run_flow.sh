#!/usr/bin/env bash
# Runs one unit, or the top (ifu), through OpenROAD-flow-scripts on ASAP7 up to
# synthesis or routing, times it at both corners and writes a summary.
# Usage: syn/run_flow.sh UNIT [synth|route]
set -u -o pipefail

# The whole run sits in one function, so bash has read all of it before the
# flow starts and an edit of this file during a long run cannot reach it
main() {
  here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
  root="$(cd "${here}/.." && pwd)"
  unit="${1:?usage: syn/run_flow.sh UNIT [synth|route]}"
  stage="${2:-synth}"
  case "${stage}" in
    synth) limit="${LTH_FLOW_TIMEOUT:-14400}" ;;
    route) limit="${LTH_FLOW_TIMEOUT:-43200}" ;;
    *) echo "run_flow: unknown stage ${stage} (synth or route)" && exit 2 ;;
  esac
  unit_dir="${unit}"
  extra_sources=""
  case "${unit}" in
    ifu | top) design=lth_ifu ;;
    ras) design=lth_ras_regs ;;
    ittage)
      design=lth_ittage
      unit_dir=tage
      ;;
    bpu)
      design=lth_bpu
      unit_dir=pred
      extra_sources="btb/ tage/ ftq/lth_ftq_meta_store.sv"
      ;;
    rstack)
      design=lth_rstack
      unit_dir=pred
      ;;
    *) design="lth_${unit}" ;;
  esac
  run="${LTH_SYN_DIR:-/tmp/lth_S}/${unit}/${stage}"
  summary="${run}/summary.txt"
  platform_dir="${FLOW_HOME:-}/platforms/asap7"
  cores="${LTH_NUM_CORES:-$(nproc)}"
  export TMPDIR=/tmp

  fail() {
    echo "run_flow: FAIL ${unit} ${stage}: $*" | tee -a "${summary}"
    exit 1
  }

  rm -rf "${run}"
  mkdir -p "${run}/src"
  : >"${summary}"
  for tool in yosys openroad make timeout python3; do
    command -v "${tool}" >/dev/null || fail "${tool} not found"
  done
  [ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point at OpenROAD-flow-scripts"

  # Sources: the top takes the design file list, a unit its own directory,
  # the shared library and every package. They are copied, so that edits
  # during a long run do not reach it.
  sources=()
  for line in $(grep -v '^//' "${root}/rtl/lth_ifu.f"); do
    keep=0
    case "${design}:${line}" in
      lth_ifu:* | *:rtl/pkg/* | *:rtl/lib/* | *:"rtl/${unit_dir}/"* | *_pkg.sv) keep=1 ;;
    esac
    for extra in ${extra_sources}; do
      case "${line}" in
        "rtl/${extra}"*) keep=1 ;;
      esac
    done
    if [ "${keep}" = 1 ]; then
      cp "${root}/${line}" "${run}/src/" || fail "missing source ${line}"
      sources+=("${run}/src/$(basename "${line}")")
    fi
  done
  [ "${#sources[@]}" -gt 0 ] || fail "no sources for ${unit}"

  # Layout sizes
  # A route run of a unit takes its rows of layout_sizes.tsv, every other
  # run builds the design at full size.
  size_defines=""
  size_params=""
  slang_params=""
  sizes=""
  if [ "${stage}" = route ]; then
    [ -f "${here}/layout_sizes.tsv" ] || fail "no layout_sizes.tsv"
    while read -r row_unit kind name layout full; do
      [ "${row_unit}" = "${unit}" ] || continue
      [ -n "${full}" ] || fail "short row for ${unit} in layout_sizes.tsv"
      case "${kind}" in
        define) size_defines="${size_defines} -D LTH_${name}=${layout}" ;;
        parameter)
          size_params="${size_params} ${name} ${layout}"
          slang_params="${slang_params} -G ${name}=${layout}"
          ;;
        *) fail "unknown size kind ${kind} in layout_sizes.tsv" ;;
      esac
      sizes="${sizes} ${name}=${layout}/${full}"
    done < <(grep -v '^#' "${here}/layout_sizes.tsv")
  fi
  sizes="${sizes# }"

  # The platform macros that the RAM wrappers pick for this design
  yosys -q -l "${run}/macros.log" -p "read_liberty -lib ${platform_dir}/lib/NLDM/fake*.lib; \
    read_slang -D SYNTHESIS -D LTH_RAM_MACROS ${size_defines} ${slang_params} --compat=vcs \
    --ignore-assertions --top ${design} ${sources[*]}; hierarchy -top ${design}; flatten; \
    tee -o ${run}/macros.txt stat" >/dev/null 2>&1 || fail "elaboration failed, see ${run}/macros.log"
  macros=$(awk '$2 ~ /^fake/ {print $2}' "${run}/macros.txt" | sort -u)
  lefs=""
  libs=""
  for macro in ${macros}; do
    lefs="${lefs} \$(PLATFORM_DIR)/lef/${macro}.lef"
    libs="${libs} \$(PLATFORM_DIR)/lib/NLDM/${macro}.lib"
  done

  cp "${here}/constraint.sdc" "${here}/hold_repair.tcl" "${run}/"
  sed -e "s|@DESIGN_NAME@|${design}|" -e "s|@DESIGN_NICKNAME@|${unit}|" \
    -e "s|@VERILOG_FILES@|${sources[*]}|" -e "s|@SDC_FILE@|${run}/constraint.sdc|" \
    -e "s|@ADDITIONAL_LEFS@|${lefs# }|" -e "s|@ADDITIONAL_LIBS@|${libs# }|" \
    -e "s|@CORE_UTILIZATION@|${LTH_CORE_UTILIZATION:-40}|" \
    -e "s|@PLACE_DENSITY@|${LTH_PLACE_DENSITY:-0.60}|" \
    -e "s|@NUM_CORES@|${cores}|" -e "s|@HOLD_REPAIR_TCL@|${run}/hold_repair.tcl|" \
    -e "s|@SIZE_DEFINES@|${size_defines# }|" -e "s|@TOP_PARAMS@|${size_params# }|" \
    "${here}/config.mk.in" >"${run}/config.mk"

  # The whole design keeps its units as separate modules through technology
  # mapping, because ABC on the flattened design runs for hours
  if [ "${design}" = lth_ifu ]; then
    printf 'export SYNTH_HIERARCHICAL = 1\nexport SYNTH_MINIMUM_KEEP_SIZE = 20000\n' >>"${run}/config.mk"
  fi

  flow=(make -f "${FLOW_HOME}/Makefile" "DESIGN_CONFIG=${run}/config.mk" "WORK_HOME=${run}" FLOW_VARIANT=base)
  echo "run_flow: ${design} ${stage} in ${run} (log ${run}/flow.log)"
  started=${SECONDS}
  (cd "${run}" && timeout --kill-after=60 "${limit}" "${flow[@]}" synth) >"${run}/flow.log" 2>&1
  rc=$?
  [ "${rc}" -ne 124 ] && [ "${rc}" -ne 137 ] || fail "timed out after ${limit} s"
  [ "${rc}" -eq 0 ] || fail "flow exited with ${rc}, see ${run}/flow.log"

  # A netlist past the cell limit is stopped here, because its routing would
  # need more memory than the host has and could take the other jobs with it
  if [ "${stage}" = route ]; then
    synth_cells=$(awk '$NF == "cells" {print $1; exit}' \
      "${run}/reports/asap7/${unit}/base/synth_stat.txt" 2>/dev/null)
    [ -n "${synth_cells}" ] || fail "no cell count in synth_stat.txt"
    cell_limit="${LTH_ROUTE_CELL_LIMIT:-40000}"
    printf 'sizes %s\ncells after synthesis %s\n' "${sizes:-full}" "${synth_cells}" >>"${summary}"
    [ "${synth_cells}" -le "${cell_limit}" ] ||
      fail "${synth_cells} cells after synthesis, past the ${cell_limit} a route run takes (LTH_ROUTE_CELL_LIMIT)"
    left=$((limit - (SECONDS - started)))
    [ "${left}" -gt 0 ] || fail "timed out after ${limit} s"
    (cd "${run}" && timeout --kill-after=60 "${left}" "${flow[@]}" route) >>"${run}/flow.log" 2>&1
    rc=$?
    [ "${rc}" -ne 124 ] && [ "${rc}" -ne 137 ] || fail "timed out after ${limit} s"
    [ "${rc}" -eq 0 ] || fail "flow exited with ${rc}, see ${run}/flow.log"
  fi

  results="${run}/results/asap7/${unit}/base"
  step=1_synth
  [ "${stage}" = route ] && step=5_route
  [ -f "${results}/${step}.odb" ] || fail "no ${step}.odb"

  # Timing at both corners, with the library list ORFS uses for each
  for corner in WC BC; do
    corner_libs=$(cd "${run}" && "${flow[@]}" "print-${corner}_LIB_FILES" 2>/dev/null |
      sed -n "s/^${corner}_LIB_FILES: //p")
    [ -n "${corner_libs}" ] || fail "no ${corner} library list"
    (cd "${run}" && LTH_ODB="${results}/${step}.odb" LTH_SDC="${results}/${step}.sdc" \
      LTH_CORNER="${corner}" LTH_STAGE="${stage}" LTH_LIBS="${corner_libs}" \
      PLATFORM_DIR="${platform_dir}" LTH_RCX_RULES="${platform_dir}/rcx_patterns.rules" \
      LTH_SPEF="${run}/${stage}_${corner}.spef" DESIGN_NAME="${design}" \
      timeout 7200 openroad -no_init -threads "${cores}" -exit "${here}/sta_report.tcl") \
      >"${run}/sta_${corner}.log" 2>&1 || fail "STA at ${corner} failed, see ${run}/sta_${corner}.log"
    grep -q "^lth: done" "${run}/sta_${corner}.log" || fail "STA at ${corner} did not finish"
  done

  value() {
    sed -n "s/^lth: $2 //p" "${run}/sta_$1.log" | head -1
  }

  for corner in WC BC; do
    for key in time_unit worst_slack_setup tns_setup worst_slack_hold tns_hold paths cells \
      cell_area macros macro_area die; do
      [ -n "$(value "${corner}" "${key}")" ] || fail "no ${key} in the ${corner} report"
    done
    [ "$(value "${corner}" paths)" -gt 0 ] || fail "no timed path at ${corner}"
    if [ "${stage}" = route ]; then
      for key in signal_nets unrouted_nets; do
        [ -n "$(value "${corner}" "${key}")" ] || fail "no ${key} in the ${corner} report"
      done
      [ "$(value "${corner}" signal_nets)" -gt 0 ] || fail "no signal net at ${corner}"
    fi
  done

  # Every figure is in picoseconds, and a macro read of a few hundred
  # picoseconds shows that the nanosecond macro libraries were scaled right
  [ "$(value WC time_unit)" = 1000 ] || fail "report time unit is not 1 ps"
  if [ -n "${macros}" ]; then
    awk -v d="$(value WC macro_clk_to_q | awk '{print $2}')" 'BEGIN { exit !(d > 20 && d < 2000) }' ||
      fail "macro clock to read data out of range, check the library units"
  fi

  status=PASS
  {
    echo "design ${design}, stage ${stage}, clock period 2500 ps"
    [ "${stage}" = synth ] && echo "sizes full"
    (cd "${run}" && "${flow[@]}" --no-print-directory elapsed)
    echo "cells $(value WC cells), cell area $(value WC cell_area) um2, macros $(value WC macros) (${macros//$'\n'/ }), macro area $(value WC macro_area) um2"
    [ "${stage}" = route ] && echo "die $(value WC die) um"
    [ "${stage}" = synth ] &&
      echo "untimed before placement: reset clear pins, and paths from $(value WC reset_sources_untimed) reset synchronizer cells"
    for corner in WC BC; do
      setup=$(value "${corner}" worst_slack_setup)
      hold=$(value "${corner}" worst_slack_hold)
      echo "${corner}: setup worst slack ${setup} ps, TNS $(value "${corner}" tns_setup) ps; hold worst slack ${hold} ps, TNS $(value "${corner}" tns_hold) ps"
      echo "${corner}: worst setup endpoints (slack ps, start, end)"
      sed -n "s/^lth: path /  /p; s/^lth: unit_path /  instance /p" "${run}/sta_${corner}.log"
      awk -v s="${setup}" 'BEGIN { exit !(s < 0) }' && status="${status/PASS/FAIL} ${corner}-setup"
      # Hold is repaired at clock tree synthesis, so it only counts after routing
      [ "${stage}" = route ] && awk -v s="${hold}" 'BEGIN { exit !(s < 0) }' &&
        status="${status/PASS/FAIL} ${corner}-hold"
    done
    if [ "${stage}" = route ]; then
      drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
        "${run}/logs/asap7/${unit}/base/5_2_route.json") || fail "no DRC count"
      echo "route DRC violations ${drc}"
      [ "${drc}" -eq 0 ] || status="${status/PASS/FAIL} drc"
      unrouted=$(value WC unrouted_nets)
      echo "unrouted nets ${unrouted} of $(value WC signal_nets)"
      [ "${unrouted}" -eq 0 ] || status="${status/PASS/FAIL} unrouted"
    fi
    echo "result ${status}"
  } >>"${summary}"
  cat "${summary}"
  [ "${status}" = PASS ]
}

# On one line, so that bash never reads past it in an edited copy of this file
main "$@"; exit
