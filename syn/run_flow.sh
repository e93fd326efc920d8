#!/usr/bin/env bash
# Runs one unit, or the top (ifu), through OpenROAD-flow-scripts on ASAP7 up to
# synthesis or routing and writes a summary of timing, cells, area and DRC.
# Usage: syn/run_flow.sh UNIT [synth|route]
set -u -o pipefail

# The whole run sits in one function, so bash has read all of it before the
# flow starts and an edit of this file during a long run cannot reach it
main() {
  here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
  root="$(cd "${here}/.." && pwd)"

  unit="${1:-}"
  stage="${2:-synth}"
  if [ -z "${unit}" ]; then
    echo "usage: syn/run_flow.sh UNIT [synth|route]"
    exit 2
  fi
  case "${stage}" in
    synth) target=synth ;;
    route) target=route ;;
    *)
      echo "run_flow: unknown stage ${stage} (synth or route)"
      exit 2
      ;;
  esac

  # Limits and places
  base="${LTH_SYN_DIR:-/tmp/lth_S}"
  run="${base}/${unit}/${stage}"
  summary="${run}/summary.txt"
  if [ "${stage}" = synth ]; then
    limit="${LTH_FLOW_TIMEOUT:-7200}"
  else
    limit="${LTH_FLOW_TIMEOUT:-43200}"
  fi
  utilization="${LTH_CORE_UTILIZATION:-40}"
  density="${LTH_PLACE_DENSITY:-0.60}"
  export TMPDIR=/tmp

  fail() {
    echo "run_flow: FAIL ${unit} ${stage}: $*" | tee -a "${summary}"
    exit 1
  }

  mkdir -p "${run}"
  : >"${summary}"

  for tool in yosys openroad make timeout python3; do
    command -v "${tool}" >/dev/null || fail "${tool} not found"
  done
  [ -n "${FLOW_HOME:-}" ] && [ -f "${FLOW_HOME}/Makefile" ] || fail "FLOW_HOME does not point at OpenROAD-flow-scripts"
  platform_dir="${FLOW_HOME}/platforms/asap7"

  # Top module and sources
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

  # The top takes the design file list. A unit takes its own directory, the
  # shared library and every package from that list. Without a list, the
  # directories are read directly and checkers are left out.
  design_list=()
  if [ -f "${root}/rtl/lth_ifu.f" ]; then
    while read -r line; do
      line="${line%%//*}"
      line="$(echo "${line}" | tr -d '[:space:]')"
      case "${line}" in
        "" | +* | -*) continue ;;
        /*) design_list+=("${line}") ;;
        *) design_list+=("${root}/${line}") ;;
      esac
    done <"${root}/rtl/lth_ifu.f"
  else
    for file in "${root}"/rtl/*/*.sv; do
      case "${file}" in
        *_checker.sv) ;;
        *) design_list+=("${file}") ;;
      esac
    done
  fi

  sources=()
  if [ "${design}" = lth_ifu ]; then
    sources=("${design_list[@]}")
  else
    [ -d "${root}/rtl/${unit_dir}" ] || fail "no rtl/${unit_dir}"
    for file in "${design_list[@]}"; do
      case "${file}" in
        "${root}/rtl/pkg/"* | "${root}/rtl/lib/"* | "${root}/rtl/${unit_dir}/"* | *_pkg.sv)
          sources+=("${file}")
          ;;
        *)
          for extra in ${extra_sources}; do
            case "${file}" in
              "${root}/rtl/${extra}"*) sources+=("${file}") ;;
            esac
          done
          ;;
      esac
    done
  fi
  [ "${#sources[@]}" -gt 0 ] || fail "no sources"

  # LTH_REPORT_ONLY=1 reports the last run of this unit and stage again
  report_only="${LTH_REPORT_ONLY:-0}"
  if [ "${report_only}" = 1 ]; then
    [ -f "${run}/config.mk" ] && [ -f "${run}/macros.txt" ] || fail "no earlier run in ${run}"
    macros=$(awk '$2 ~ /^fake/ {print $2}' "${run}/macros.txt" | sort -u)
  else
    # Snapshot, so that edits during a long run do not reach it
    rm -rf "${run}/src"
    mkdir -p "${run}/src"
    snapshot=()
    for file in "${sources[@]}"; do
      [ -f "${file}" ] || fail "missing source ${file}"
      cp "${file}" "${run}/src/"
      snapshot+=("${run}/src/$(basename "${file}")")
    done

    # Macros the RAM wrappers pick for this design
    macro_libs=("${platform_dir}"/lib/NLDM/fake*.lib)
    yosys -q -l "${run}/macros.log" -p "read_liberty -lib ${macro_libs[*]}; \
      read_slang -D SYNTHESIS -D LTH_RAM_MACROS --compat=vcs --ignore-assertions \
      --top ${design} ${snapshot[*]}; hierarchy -top ${design}; flatten; \
      tee -o ${run}/macros.txt stat" >/dev/null 2>&1 || fail "elaboration failed, see ${run}/macros.log"
    macros=$(awk '$2 ~ /^fake/ {print $2}' "${run}/macros.txt" | sort -u)
    lefs=""
    libs=""
    for macro in ${macros}; do
      lefs="${lefs} \$(PLATFORM_DIR)/lef/${macro}.lef"
      libs="${libs} \$(PLATFORM_DIR)/lib/NLDM/${macro}.lib"
    done

    # Flow configuration
    sed -e "s|@DESIGN_NAME@|${design}|" \
      -e "s|@DESIGN_NICKNAME@|${unit}|" \
      -e "s|@VERILOG_FILES@|${snapshot[*]}|" \
      -e "s|@SDC_FILE@|${here}/constraint.sdc|" \
      -e "s|@ADDITIONAL_LEFS@|${lefs# }|" \
      -e "s|@ADDITIONAL_LIBS@|${libs# }|" \
      -e "s|@CORE_UTILIZATION@|${utilization}|" \
      -e "s|@PLACE_DENSITY@|${density}|" \
      "${here}/config.mk.in" >"${run}/config.mk"
    cp "${here}/constraint.sdc" "${run}/constraint.sdc"
    sed -i "s|${here}/constraint.sdc|${run}/constraint.sdc|" "${run}/config.mk"
  fi

  flow=(make -f "${FLOW_HOME}/Makefile" "DESIGN_CONFIG=${run}/config.mk" "WORK_HOME=${run}" FLOW_VARIANT=base)
  results="${run}/results/asap7/${unit}/base"
  logs="${run}/logs/asap7/${unit}/base"

  # Flow run, from scratch
  if [ "${report_only}" != 1 ]; then
    rm -rf "${run}/results" "${run}/reports" "${run}/logs" "${run}/objects"
    echo "run_flow: ${design} ${stage} in ${run} (log ${run}/flow.log)"
    (cd "${run}" && timeout --kill-after=60 "${limit}" "${flow[@]}" "${target}") >"${run}/flow.log" 2>&1
    rc=$?
    if [ "${rc}" -eq 124 ] || [ "${rc}" -eq 137 ]; then
      fail "timed out after ${limit} s"
    fi
    [ "${rc}" -eq 0 ] || fail "flow exited with ${rc}, see ${run}/flow.log"
  fi

  # Stage times and peak memory as the flow logged them
  elapsed=$(grep -h "^Elapsed time" "${logs}"/*.log 2>/dev/null |
    sed 's/^Elapsed time: \([0-9:.]*\).*/\1/' |
    awk -F: '{ if (NF == 3) s += $1 * 3600 + $2 * 60 + $3; else s += $1 * 60 + $2 } END { printf "%d", s }')
  peak=$(grep -h "^Elapsed time" "${logs}"/*.log 2>/dev/null |
    sed -n 's/.*Peak memory: \([0-9]*\)KB.*/\1/p' | sort -n | tail -1)
  [ -n "${peak}" ] || fail "no stage times in ${logs}"

  if [ "${stage}" = synth ]; then
    odb="${results}/1_synth.odb"
    sdc="${results}/1_synth.sdc"
  else
    odb="${results}/5_route.odb"
    sdc="${results}/5_route.sdc"
  fi
  [ -f "${odb}" ] || fail "no ${odb}"
  [ -f "${sdc}" ] || fail "no ${sdc}"

  # Timing at both corners
  for corner in WC BC; do
    corner_libs=$(cd "${run}" && "${flow[@]}" "print-${corner}_LIB_FILES" 2>/dev/null |
      sed -n "s/^${corner}_LIB_FILES: //p")
    [ -n "${corner_libs}" ] || fail "no ${corner} library list"
    (cd "${run}" && LTH_ODB="${odb}" LTH_SDC="${sdc}" LTH_CORNER="${corner}" \
      LTH_STAGE="${stage}" LTH_LIBS="${corner_libs}" PLATFORM_DIR="${platform_dir}" \
      LTH_RCX_RULES="${platform_dir}/rcx_patterns.rules" \
      LTH_SPEF="${run}/${stage}_${corner}.spef" DESIGN_NAME="${design}" \
      timeout 7200 openroad -no_init -threads 2 -exit "${here}/sta_report.tcl") \
      >"${run}/sta_${corner}.log" 2>&1 || fail "STA at ${corner} failed, see ${run}/sta_${corner}.log"
    grep -q "^lth: done" "${run}/sta_${corner}.log" || fail "STA at ${corner} did not finish"
  done

  # Summary
  for corner in WC BC; do
    for key in time_unit worst_slack_setup tns_setup worst_slack_hold tns_hold paths cells \
      cell_area macros macro_area die; do
      grep -q "^lth: ${key} " "${run}/sta_${corner}.log" || fail "no ${key} in the ${corner} report"
    done
  done
  if [ -n "${macros}" ]; then
    grep -q "^lth: macro_clk_to_q " "${run}/sta_WC.log" || fail "no macro read arc in the WC report"
  fi
  if [ "${stage}" = synth ]; then
    grep -q "^lth: reset_sources_untimed " "${run}/sta_WC.log" || fail "no reset line in the WC report"
  fi

  value() {
    sed -n "s/^lth: $2 //p" "${run}/sta_$1.log" | head -1
  }

  for corner in WC BC; do
    [ "$(value "${corner}" paths)" -gt 0 ] || fail "no timed path at ${corner}"
  done

  # Every figure below is in picoseconds, and a macro read of a few hundred
  # picoseconds shows that the nanosecond macro libraries were scaled right
  [ "$(value WC time_unit)" = 1000 ] || fail "report time unit is not 1 ps"
  if [ -n "${macros}" ]; then
    macro_delay=$(value WC macro_clk_to_q | awk '{print $2}')
    awk -v d="${macro_delay}" 'BEGIN { exit !(d > 20 && d < 2000) }' ||
      fail "macro clock to read data of ${macro_delay} ps, check the library units"
  fi

  {
    echo "design ${design}, stage ${stage}, clock period 2500 ps"
    echo "flow stages ${elapsed} s, peak memory $((peak / 1024)) MB"
    echo "cells $(value WC cells), cell area $(value WC cell_area) um2, macros $(value WC macros), macro area $(value WC macro_area) um2"
    if [ "${stage}" = route ]; then
      echo "die $(value WC die) um"
    fi
    if [ "${stage}" = synth ]; then
      echo "untimed before placement: reset clear pins, and paths from $(value WC reset_sources_untimed) reset synchronizer cells"
    fi
    if [ -n "${macros}" ]; then
      echo "macros used: $(echo "${macros}" | tr '\n' ' ')"
      echo "macro clock to read data at WC: $(value WC macro_clk_to_q) ps"
    fi
  } >>"${summary}"

  status=PASS
  problems=""
  for corner in WC BC; do
    setup=$(value "${corner}" worst_slack_setup)
    setup_tns=$(value "${corner}" tns_setup)
    hold=$(value "${corner}" worst_slack_hold)
    hold_tns=$(value "${corner}" tns_hold)
    paths=$(value "${corner}" paths)
    {
      echo "${corner}: setup worst slack ${setup} ps, TNS ${setup_tns} ps; hold worst slack ${hold} ps, TNS ${hold_tns} ps"
      echo "${corner}: ${paths} worst setup endpoints (slack ps, start, end)"
      sed -n "s/^lth: path /  /p" "${run}/sta_${corner}.log"
      if grep -q "^lth: unit_path " "${run}/sta_${corner}.log"; then
        echo "${corner}: worst setup endpoint in each instance (slack ps, start, end)"
        sed -n "s/^lth: unit_path /  /p" "${run}/sta_${corner}.log"
      fi
    } >>"${summary}"
    if awk -v s="${setup}" 'BEGIN { exit !(s < 0) }'; then
      status=FAIL
      problems="${problems} ${corner}-setup"
    fi
    # Hold is repaired at clock tree synthesis, so it only counts after routing
    if [ "${stage}" = route ] && awk -v s="${hold}" 'BEGIN { exit !(s < 0) }'; then
      status=FAIL
      problems="${problems} ${corner}-hold"
    fi
  done

  if [ "${stage}" = route ]; then
    drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
      "${logs}/5_2_route.json" 2>/dev/null)
    [ -n "${drc}" ] || fail "no DRC count in ${logs}/5_2_route.json"
    echo "route DRC violations ${drc}" >>"${summary}"
    if [ "${drc}" -ne 0 ]; then
      status=FAIL
      problems="${problems} drc"
    fi
  fi

  echo "result ${status}${problems}" >>"${summary}"
  cat "${summary}"
  [ "${status}" = PASS ]
}

main "$@"
