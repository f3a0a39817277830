// Verilator main of the gl_lsu testbench
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vgl_lsu.h"
#include "agent.h"
#include "core_model.h"
#include "counter_check.h"
#include "directed_writer.h"
#include "error_log.h"
#include "holdoff_monitor.h"
#include "io_device.h"
#include "l2_model.h"
#include "occupancy.h"
#include "ref_model.h"
#include "register_port.h"
#include "release_agent.h"
#include "rvwmo.h"
#include "scoreboard.h"
#include "tlb_model.h"
#include "trace.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "vp_model.h"

using namespace gl;

namespace {

constexpr uint64_t VA_MASK = (uint64_t{1} << 48) - 1;
constexpr uint64_t DIRECTED_BASE = 0x10'0000;  // directed tests place their data from 1 MiB up

// i_disp_*_atomic kinds, and gl_pkg amo_op_e codes indexed by AmoOp
constexpr uint8_t ATOMIC_LR = 1;
constexpr uint8_t ATOMIC_SC = 2;
constexpr uint8_t ATOMIC_AMO = 3;
constexpr uint8_t AMO_OP_CODES[] = {0, 0, 1, 2, 3, 4, 5, 6, 7, 8};

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// Options

struct Target {
  std::string figure;
  bool at_least = true;
  double value = 0;
};

struct Options {
  std::string name = "unnamed";
  std::string elf;
  std::string log;
  std::string directed;
  uint64_t seed = 1;

  // L2
  unsigned latency = 30;
  unsigned req_credits = 4;
  unsigned wb_credits = 4;
  unsigned snp_data_credits = 4;
  unsigned rsp_credit_use = 4;
  unsigned snp_credit_use = 2;
  double error_rate = 0;
  std::array<double, RSP_OPS> error_rates{};
  int error_req_op = -1;
  std::vector<DirectedError> errors;
  std::vector<uint64_t> ownership_errors;
  std::string ownership_error_symbol;
  unsigned ownership_error_lines = 0;
  bool wback_error_behind_own = false;
  uint64_t protocol_error_at = UINT64_MAX;
  unsigned wback_ack_delay = 0;
  unsigned credit_hold = 0;
  double delay_rate = 0;
  unsigned delay_max = 8;
  bool beat_gap = false;
  double grant_exclusive = 1.0;
  double grant_modified = 0.0;

  // Second hart
  bool agent = false;
  unsigned agent_period = 200;
  unsigned agent_hold_min = 4;
  unsigned agent_hold_max = 60;
  bool agent_written_lines = false;
  std::vector<std::string> agent_symbols;
  bool release_agent = false;
  uint64_t release_old = 0;
  bool check_holdoff = false;
  bool agent_write = false;
  unsigned agent_lines = 16;
  std::string litmus;
  unsigned litmus_gap = 6;

  // Core side
  double flush_rate = 0;
  double backpressure = 0;
  unsigned window = 48;
  uint64_t reset_at = 0;
  unsigned reset_cycles = 6;
  uint64_t max_cycles = 3'000'000;
  uint64_t watchdog = 5000;
  unsigned interrupt_sweep = 0;
  double early_loads = -1;  // below 0: 0.5 in trace runs and random directed lists, else 0
  double issue_shuffle = 0;
  double atomic_one_tag = 0;  // chance that an atomic is looked up on both lanes under one decode tag
  unsigned alu_latency = 1;
  unsigned dispatch_delay_min = 3;
  unsigned dispatch_delay_max = 3;
  int build_bits = -1;

  // Translation
  std::string satp = "bare";
  unsigned page_level = 0;
  std::string alias_symbol;  // trace runs: groups of four pages from here, each mapped onto its first page
  unsigned alias_groups = 0;
  uint64_t pa_offset = 0x8000'0000ull;
  bool accessed = true;
  bool dirty = true;
  std::string priv;
  unsigned invalid_pages = 0;
  unsigned asid = 1;
  bool global_pages = false;
  int sum = -1;  // 0 or 1: mstatus.SUM, with every page a user page
  int mxr = -1;  // 0 or 1: mstatus.MXR, with every page of a directed list execute-only
  std::vector<uint64_t> walk_faults;  // VAs whose leaf table the page tables place outside memory
  bool reset_remap = false;
  unsigned reset_invalid_pages = 0;
  bool reset_on_walk = false;
  bool tlb_answer_at_reset = false;
  unsigned tlb_latency_min = 4;
  unsigned tlb_latency_max = 40;
  double tlb_ready_rate = 1.0;

  // Directed generators
  unsigned ops = 2000;
  unsigned lines = 64;

  // Address-space switches at a quiet point after a marker load: SYMBOL:satp or SYMBOL:priv
  std::vector<std::pair<std::string, std::string>> switches;

  // Registers: CTRL writes at cycles counted from the end of the power-on reset, and register
  // traffic with a check sequence after every reset while the core waits
  std::vector<std::pair<uint64_t, uint64_t>> ctrl_writes;
  bool reg_traffic = false;

  // Counter writes at cycles counted like the CTRL writes, and reads of the port counters in the
  // run, each checked exactly
  struct CounterWrite {
    uint64_t cycle;
    unsigned counter;
    uint64_t value;
  };
  std::vector<CounterWrite> counter_writes;
  bool counter_reads = false;

  // Error log read and cleared in the run, and the unlisted and read-only addresses probed at power-on
  bool err_poll = false;
  bool reg_probe = false;

  // Writes of bit 0 to other registers while the error log holds an error, and a random payload on
  // every cycle of the register port that carries no write
  bool err_other_writes = false;
  bool reg_junk = false;

  // The predictor counters written at power-on and read in the next cycle
  bool counter_probe = false;

  // Loads whose PC lies between two program symbols, for the figure vp_coverage_range
  std::string vp_range_from;
  std::string vp_range_to;

  std::vector<Target> targets;
  int64_t trace_line = -1;  // physical line whose link messages are printed
  uint64_t window_from = 0;  // loads-per-cycle window, in committed loads
  uint64_t window_to = 0;
  bool verbose = false;
};

[[noreturn]] void usage(const std::string &message) {
  std::fprintf(stderr, "tb_top: %s\n", message.c_str());
  std::fprintf(stderr,
               "usage: tb_top --name NAME (--elf F --log F | --directed TEST) [--seed N]\n"
               "  L2:     --latency N --req-credits N --wb-credits N --snp-data-credits N --rsp-credits N\n"
               "          --snp-credits N --error-rate P --error-OP P (OP grant|grantdata|wback|ncdata|ncack)\n"
               "          --error-req REQ --error-at OP:N[:REQ] --error-line OP:LINE_PA --error-own N[,N...]\n"
               "          --error-own-first SYMBOL:LINES --error-wback-behind-own --protocol-error-at CYCLE\n"
               "          --delay-rate P --delay-max N --wback-ack-delay N --credit-hold N\n"
               "          --beat-gap\n"
               "          --grant-shared P --grant-modified P\n"
               "  agent:  --agent --agent-period N --agent-written --agent-symbols S1,S2 --release-agent OLD\n"
               "          --check-holdoff --agent-write --agent-lines N --agent-hold MIN:MAX\n"
               "          --agent-litmus mp|mp_fence|mp_ptr|corr|sb|lb --agent-gap N\n"
               "  core:   --flush-rate P --backpressure P --window N --reset-at CYCLE --reset-cycles N\n"
               "          --max-cycles N --watchdog N --interrupt-sweep N --early-loads P\n"
               "          --issue-shuffle P --alu-latency N --dispatch-delay MIN[:MAX] --build-bits N\n"
               "          --atomic-one-tag --atomic-one-tag-rate P\n"
               "  vm:     --satp bare|sv39|sv48 --page 4k|2m|1g --pa-offset X --clear-a --clear-d --priv m|s|u\n"
               "          --invalid-pages N --tlb-latency MIN:MAX --tlb-ready P --switch SYMBOL:satp|priv\n"
               "          --asid N --global --reset-remap --reset-invalid-pages N --reset-on-walk\n"
               "          --tlb-answer-at-reset --sum 0|1 --mxr 0|1 --walk-access-fault VA --alias-groups SYMBOL:N\n"
               "  regs:   --ctrl-at CYCLE:VALUE --reg-traffic --counter-at CYCLE:NAME:VALUE --counter-reads\n"
               "          --err-poll --err-other-writes --reg-probe --counter-probe --reg-junk\n"
               "  tests:  --ops N --lines N --window-loads FROM:TO --verbose --trace-line PA\n"
               "          --target FIGURE>=VALUE|FIGURE<=VALUE\n"
               "          (lpc, lpc_window, spc_window, fill_bw, fill_bw_pct, load_to_use, violations,\n"
               "          exposed, mdp_on_violations, mdp_off_violations, mdp_off_violation_pct, agent_values,\n"
               "          pred_latency, vp_coverage, vp_accuracy and the vp_ counts\n"
               "          of the predictor model, stores, atomics, flushes, interrupts, agent_writes,\n"
               "          refetches, head_flush_requests, flush_misses, sc_retries, ownership_error_faults,\n"
               "          flushed_atomic_errors, error_log_entries, error_log_lag, error_log_holds,\n"
               "          error_log_junk_cycles, reg_junk_writes, ldq_peak, stq_peak, walks,\n"
               "          fills_in_flight_max, read_shared, writebacks_in_flight_max, satp_switches,\n"
               "          satp_switch_walks, flush_rounds, store_drain_max, atomics_one_tag,\n"
               "          atomics_one_tag_dispatched, atomics_two_tags)\n");
  std::exit(2);
}

uint64_t parse_number(const std::string &text) {
  size_t used = 0;
  uint64_t value = std::stoull(text, &used, 0);
  if (used != text.size()) throw std::invalid_argument("bad number " + text);
  return value;
}

int rsp_op_of(const std::string &name) {
  if (name == "grant") return RSP_GRANT;
  if (name == "grantdata") return RSP_GRANT_DATA;
  if (name == "wback") return RSP_WB_ACK;
  if (name == "ncdata") return RSP_NC_DATA;
  if (name == "ncack") return RSP_NC_ACK;
  usage("unknown response op " + name);
}

int req_op_of(const std::string &name) {
  static const char *names[] = {"readshared", "readunique", "upgrade", "writeback", "readnc", "writenc"};
  for (int op = 0; op < 6; op++)
    if (name == names[op]) return op;
  usage("unknown request op " + name);
}

Options parse(int argc, char **argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+verilator", 0) == 0) continue;
    if (arg.rfind("--", 0) != 0) usage("unexpected argument " + arg);
    std::string key = arg.substr(2);
    std::string value;
    size_t equals = key.find('=');
    bool flag_only = key == "agent" || key == "beat-gap" || key == "clear-a" || key == "clear-d" ||
                     key == "agent-written" || key == "agent-write" || key == "verbose" ||
                     key == "check-holdoff" || key == "reg-traffic" || key == "global" || key == "reset-remap" ||
                     key == "reset-on-walk" || key == "tlb-answer-at-reset" || key == "counter-reads" ||
                     key == "error-wback-behind-own" || key == "err-poll" || key == "reg-probe" ||
                     key == "counter-probe" || key == "atomic-one-tag" || key == "err-other-writes" ||
                     key == "reg-junk";
    if (equals != std::string::npos) {
      value = key.substr(equals + 1);
      key = key.substr(0, equals);
    } else if (!flag_only) {
      if (i + 1 >= argc) usage("missing value for --" + key);
      value = argv[++i];
    }
    try {
      if (key == "name") options.name = value;
      else if (key == "elf") options.elf = value;
      else if (key == "log") options.log = value;
      else if (key == "directed") options.directed = value;
      else if (key == "seed") options.seed = parse_number(value);
      else if (key == "latency") options.latency = unsigned(parse_number(value));
      else if (key == "req-credits") options.req_credits = unsigned(parse_number(value));
      else if (key == "wb-credits") options.wb_credits = unsigned(parse_number(value));
      else if (key == "snp-data-credits") options.snp_data_credits = unsigned(parse_number(value));
      else if (key == "rsp-credits") options.rsp_credit_use = unsigned(parse_number(value));
      else if (key == "snp-credits") options.snp_credit_use = unsigned(parse_number(value));
      else if (key == "credits") {
        unsigned credits = unsigned(parse_number(value));
        options.req_credits = options.wb_credits = options.snp_data_credits = credits;
        options.rsp_credit_use = std::min(credits, LSU_RSP_CREDITS);
        options.snp_credit_use = std::min(credits, LSU_SNP_CREDITS);
      } else if (key == "error-rate") options.error_rate = std::stod(value);
      else if (key == "error-req") options.error_req_op = req_op_of(value);
      else if (key == "error-own-first") {
        size_t colon = value.rfind(':');
        if (colon == std::string::npos) usage("--error-own-first needs SYMBOL:LINES");
        options.ownership_error_symbol = value.substr(0, colon);
        options.ownership_error_lines = unsigned(parse_number(value.substr(colon + 1)));
      } else if (key == "error-wback-behind-own") options.wback_error_behind_own = true;
      else if (key == "protocol-error-at") options.protocol_error_at = parse_number(value);
      else if (key == "err-poll") options.err_poll = true;
      else if (key == "err-other-writes") options.err_other_writes = true;
      else if (key == "reg-junk") options.reg_junk = true;
      else if (key == "reg-probe") options.reg_probe = true;
      else if (key == "counter-probe") options.counter_probe = true;
      else if (key == "vp-range") {
        size_t colon = value.find(':');
        if (colon == std::string::npos) usage("--vp-range needs FROM:TO");
        options.vp_range_from = value.substr(0, colon);
        options.vp_range_to = value.substr(colon + 1);
      }
      else if (key.rfind("error-", 0) == 0 && key != "error-at" && key != "error-line" && key != "error-own")
        options.error_rates[size_t(rsp_op_of(key.substr(6)))] = std::stod(value);
      else if (key == "error-at" || key == "error-line") {
        DirectedError error;
        size_t colon = value.find(':');
        if (colon == std::string::npos) usage("--" + key + " needs OP:N");
        error.op = uint8_t(rsp_op_of(value.substr(0, colon)));
        std::string rest = value.substr(colon + 1);
        size_t second = rest.find(':');
        if (second != std::string::npos) {
          error.req_op = req_op_of(rest.substr(second + 1));
          rest = rest.substr(0, second);
        }
        if (key == "error-at") error.nth = int64_t(parse_number(rest));
        else error.line = int64_t(parse_number(rest) >> LINE_SHIFT);
        options.errors.push_back(error);
      } else if (key == "error-own") {
        for (size_t start = 0; start <= value.size();) {
          size_t comma = value.find(',', start);
          if (comma == std::string::npos) comma = value.size();
          options.ownership_errors.push_back(parse_number(value.substr(start, comma - start)));
          start = comma + 1;
        }
      } else if (key == "delay-rate") options.delay_rate = std::stod(value);
      else if (key == "delay-max") options.delay_max = unsigned(parse_number(value));
      else if (key == "wback-ack-delay") options.wback_ack_delay = unsigned(parse_number(value));
      else if (key == "credit-hold") options.credit_hold = unsigned(parse_number(value));
      else if (key == "agent-hold") {
        size_t colon = value.find(':');
        if (colon == std::string::npos) usage("--agent-hold needs MIN:MAX");
        options.agent_hold_min = unsigned(parse_number(value.substr(0, colon)));
        options.agent_hold_max = unsigned(parse_number(value.substr(colon + 1)));
      } else if (key == "trace-line") {
        options.trace_line = int64_t(parse_number(value) >> LINE_SHIFT);
      } else if (key == "alias-groups") {
        size_t colon = value.rfind(':');
        if (colon == std::string::npos) usage("--alias-groups needs SYMBOL:N");
        options.alias_symbol = value.substr(0, colon);
        options.alias_groups = unsigned(parse_number(value.substr(colon + 1)));
      }
      else if (key == "beat-gap") options.beat_gap = true;
      else if (key == "grant-shared") options.grant_exclusive = 1.0 - std::stod(value);
      else if (key == "grant-modified") options.grant_modified = std::stod(value);
      else if (key == "agent") options.agent = true;
      else if (key == "agent-period") options.agent_period = unsigned(parse_number(value));
      else if (key == "agent-written") options.agent_written_lines = true;
      else if (key == "agent-symbols") {
        for (size_t start = 0; start <= value.size();) {
          size_t comma = value.find(',', start);
          if (comma == std::string::npos) comma = value.size();
          options.agent_symbols.push_back(value.substr(start, comma - start));
          start = comma + 1;
        }
      } else if (key == "release-agent") {
        options.release_agent = true;
        options.release_old = parse_number(value);
      } else if (key == "check-holdoff") options.check_holdoff = true;
      else if (key == "interrupt-sweep") options.interrupt_sweep = unsigned(parse_number(value));
      else if (key == "agent-write") options.agent_write = true;
      else if (key == "agent-lines") options.agent_lines = unsigned(parse_number(value));
      else if (key == "agent-litmus") options.litmus = value;
      else if (key == "agent-gap") options.litmus_gap = unsigned(parse_number(value));
      else if (key == "early-loads") options.early_loads = std::stod(value);
      else if (key == "alu-latency") options.alu_latency = unsigned(parse_number(value));
      else if (key == "dispatch-delay") {
        size_t colon = value.find(':');
        options.dispatch_delay_min = unsigned(parse_number(value.substr(0, colon)));
        options.dispatch_delay_max =
            colon == std::string::npos ? options.dispatch_delay_min : unsigned(parse_number(value.substr(colon + 1)));
        if (options.dispatch_delay_max < options.dispatch_delay_min) usage("--dispatch-delay needs MIN:MAX with MIN <= MAX");
      }
      else if (key == "issue-shuffle") options.issue_shuffle = std::stod(value);
      else if (key == "atomic-one-tag") options.atomic_one_tag = 1.0;
      else if (key == "atomic-one-tag-rate") options.atomic_one_tag = std::stod(value);
      else if (key == "build-bits") options.build_bits = int(parse_number(value));
      else if (key == "flush-rate") options.flush_rate = std::stod(value);
      else if (key == "backpressure") options.backpressure = std::stod(value);
      else if (key == "window") options.window = unsigned(parse_number(value));
      else if (key == "reset-at") options.reset_at = parse_number(value);
      else if (key == "reset-cycles") options.reset_cycles = unsigned(parse_number(value));
      else if (key == "max-cycles") options.max_cycles = parse_number(value);
      else if (key == "watchdog") options.watchdog = parse_number(value);
      else if (key == "satp") options.satp = value;
      else if (key == "page") {
        if (value == "4k") options.page_level = 0;
        else if (value == "2m") options.page_level = 1;
        else if (value == "1g") options.page_level = 2;
        else usage("page size is 4k, 2m or 1g");
      } else if (key == "pa-offset") options.pa_offset = parse_number(value);
      else if (key == "clear-a") options.accessed = false;
      else if (key == "clear-d") options.dirty = false;
      else if (key == "priv") options.priv = value;
      else if (key == "invalid-pages") options.invalid_pages = unsigned(parse_number(value));
      else if (key == "asid") options.asid = unsigned(parse_number(value));
      else if (key == "global") options.global_pages = true;
      else if (key == "sum") options.sum = int(parse_number(value));
      else if (key == "walk-access-fault") options.walk_faults.push_back(parse_number(value));
      else if (key == "mxr") options.mxr = int(parse_number(value));
      else if (key == "reset-remap") options.reset_remap = true;
      else if (key == "reset-invalid-pages") options.reset_invalid_pages = unsigned(parse_number(value));
      else if (key == "reset-on-walk") options.reset_on_walk = true;
      else if (key == "tlb-answer-at-reset") options.tlb_answer_at_reset = true;
      else if (key == "tlb-latency") {
        size_t colon = value.find(':');
        options.tlb_latency_min = unsigned(parse_number(value.substr(0, colon)));
        options.tlb_latency_max =
            colon == std::string::npos ? options.tlb_latency_min : unsigned(parse_number(value.substr(colon + 1)));
      } else if (key == "tlb-ready") options.tlb_ready_rate = std::stod(value);
      else if (key == "switch") {
        size_t colon = value.rfind(':');
        if (colon == std::string::npos || (value.substr(colon + 1) != "satp" && value.substr(colon + 1) != "priv"))
          usage("--switch needs SYMBOL:satp or SYMBOL:priv");
        options.switches.push_back({value.substr(0, colon), value.substr(colon + 1)});
      } else if (key == "ctrl-at") {
        size_t colon = value.find(':');
        if (colon == std::string::npos) usage("--ctrl-at needs CYCLE:VALUE");
        options.ctrl_writes.push_back({parse_number(value.substr(0, colon)), parse_number(value.substr(colon + 1))});
      } else if (key == "reg-traffic") options.reg_traffic = true;
      else if (key == "counter-at") {
        size_t first = value.find(':');
        size_t second = value.rfind(':');
        if (first == std::string::npos || second == first) usage("--counter-at needs CYCLE:NAME:VALUE");
        std::string name = value.substr(first + 1, second - first - 1);
        unsigned counter = 0;
        while (counter < COUNTERS && name != counter_name(counter)) counter++;
        if (!CounterTrace::traced(counter)) usage("--counter-at takes loads, stores, misses or pred_made");
        options.counter_writes.push_back(
            {parse_number(value.substr(0, first)), counter, parse_number(value.substr(second + 1))});
      } else if (key == "counter-reads") options.counter_reads = true;
      else if (key == "ops") options.ops = unsigned(parse_number(value));
      else if (key == "lines") options.lines = unsigned(parse_number(value));
      else if (key == "target") {
        Target target;
        size_t at = value.find(">=");
        target.at_least = at != std::string::npos;
        if (!target.at_least) at = value.find("<=");
        if (at == std::string::npos) usage("--target needs FIGURE>=VALUE or FIGURE<=VALUE");
        target.figure = value.substr(0, at);
        target.value = std::stod(value.substr(at + 2));
        options.targets.push_back(target);
      } else if (key == "window-loads") {
        size_t colon = value.find(':');
        if (colon == std::string::npos) usage("--window-loads needs FROM:TO");
        options.window_from = parse_number(value.substr(0, colon));
        options.window_to = parse_number(value.substr(colon + 1));
      } else if (key == "verbose") options.verbose = true;
      else usage("unknown option --" + key);
    } catch (const std::invalid_argument &) {
      usage("bad value '" + value + "' for --" + key);
    }
  }
  if (options.elf.empty() == options.directed.empty()) usage("give either --elf/--log or --directed");
  if (options.atomic_one_tag > 0 && options.elf.empty())
    usage("--atomic-one-tag and --atomic-one-tag-rate need a program");
  if (!options.elf.empty() && options.log.empty()) usage("--elf needs --log");
  if (options.release_agent && options.agent) usage("--release-agent and --agent are two agents for one slot");
  if ((options.release_agent || !options.agent_symbols.empty()) && options.elf.empty())
    usage("--release-agent and --agent-symbols need a program");
  if ((options.agent_write || !options.litmus.empty()) && (options.elf.empty() || options.reset_at))
    usage("--agent-write and --agent-litmus need a trace run without --reset-at");
  if (!options.ctrl_writes.empty() && (options.reg_traffic || options.reset_at))
    usage("--ctrl-at goes without --reg-traffic and --reset-at, which write or reset CTRL themselves");
  if ((options.counter_reads || !options.counter_writes.empty()) && options.reg_traffic)
    usage("--counter-at and --counter-reads go without --reg-traffic, which writes the counters itself");
  if (options.err_poll && (options.reg_traffic || options.counter_reads || options.reset_at))
    usage("--err-poll goes without --reg-traffic, --counter-reads and --reset-at, which use the port or clear the log");
  if (options.err_other_writes && !options.err_poll) usage("--err-other-writes needs --err-poll");
  if (options.reg_probe && (options.reg_traffic || options.reset_at))
    usage("--reg-probe goes without --reg-traffic and --reset-at");
  if (options.counter_probe && (options.reg_traffic || options.reset_at || options.counter_reads))
    usage("--counter-probe goes without --reg-traffic, --reset-at and --counter-reads");
  if (!options.vp_range_from.empty() && options.elf.empty()) usage("--vp-range needs a program");
  if (!options.ownership_error_symbol.empty() && options.elf.empty()) usage("--error-own-first needs a program");
  if (!options.counter_writes.empty() && !options.counter_reads)
    usage("--counter-at needs --counter-reads, whose exact check allows for the writes");
  bool reset_translation = options.reset_remap || options.reset_invalid_pages;
  if ((reset_translation || options.reset_on_walk || options.tlb_answer_at_reset) && !options.reset_at)
    usage("--reset-remap, --reset-invalid-pages, --reset-on-walk and --tlb-answer-at-reset need --reset-at");
  if (reset_translation && (options.directed.empty() || options.satp == "bare"))
    usage("--reset-remap and --reset-invalid-pages need a directed run with --satp");
  if (options.asid >= (1u << 16)) usage("--asid takes 16 bits");
  if ((options.sum >= 0 || options.mxr >= 0) && (options.satp == "bare" || options.directed.empty()))
    usage("--sum and --mxr need a directed run with --satp");
  std::sort(options.ctrl_writes.begin(), options.ctrl_writes.end());
  if (options.early_loads < 0)
    options.early_loads = !options.elf.empty() || options.directed == "random" || options.directed == "alias" ? 0.5 : 0;
  for (double &rate : options.error_rates)
    if (rate == 0) rate = options.error_rate;
  return options;
}

// DUT glue

void apply_core(Vgl_lsu &dut, const LsuInputs &in) {
  auto bits = [](const bool *values, unsigned count) {
    unsigned word = 0;
    for (unsigned i = 0; i < count; i++) word |= unsigned(values[i]) << i;
    return word;
  };
  dut.i_dec_ld_valid = bits(in.dec_ld_valid, DEC_LOADS);
  dut.i_dec_ld_signed = bits(in.dec_ld_signed, DEC_LOADS);
  for (unsigned k = 0; k < DEC_LOADS; k++) {
    dut.i_dec_ld_pc[k] = in.dec_ld_pc[k] & VA_MASK;
    dut.i_dec_ld_size[k] = in.dec_ld_size[k] & 3;
    dut.i_dec_ld_tag[k] = in.dec_ld_tag[k] & 31;
  }
  dut.i_dec_st_valid = in.dec_st_valid;
  dut.i_dec_st_pc = in.dec_st_pc & VA_MASK;
  dut.i_dec_st_tag = in.dec_st_tag & 31;

  dut.i_disp_ld_valid = bits(in.disp_ld_valid, DEC_LOADS);
  dut.i_disp_ld_has_dest = bits(in.disp_ld_has_dest, DEC_LOADS);
  dut.i_disp_ld_signed = bits(in.disp_ld_signed, DEC_LOADS);
  dut.i_disp_ld_aq = bits(in.disp_ld_aq, DEC_LOADS);
  dut.i_disp_ld_rl = bits(in.disp_ld_rl, DEC_LOADS);
  dut.i_disp_ld_pred_used = bits(in.disp_ld_pred_used, DEC_LOADS);
  for (unsigned k = 0; k < DEC_LOADS; k++) {
    dut.i_disp_ld_rob_id[k] = in.disp_ld_rob_id[k];
    dut.i_disp_ld_ptag[k] = in.disp_ld_ptag[k];
    dut.i_disp_ld_size[k] = in.disp_ld_size[k] & 3;
    dut.i_disp_ld_atomic[k] = in.disp_ld_atomic[k] & 3;
    dut.i_disp_ld_amo_op[k] = in.disp_ld_amo_op[k] & 15;
    dut.i_disp_ld_pc[k] = in.disp_ld_pc[k] & VA_MASK;
    dut.i_disp_ld_dec_tag[k] = in.disp_ld_dec_tag[k] & 31;
    dut.i_disp_ld_pred_value[k] = in.disp_ld_pred_value[k];
  }
  dut.i_disp_st_valid = in.disp_st_valid;
  dut.i_disp_st_older = bits(in.disp_st_older, DEC_LOADS);
  dut.i_disp_st_rob_id = in.disp_st_rob_id;
  dut.i_disp_st_size = in.disp_st_size & 3;
  dut.i_disp_st_atomic = in.disp_st_atomic & 3;
  dut.i_disp_st_amo_op = in.disp_st_amo_op & 15;
  dut.i_disp_st_aq = in.disp_st_aq;
  dut.i_disp_st_rl = in.disp_st_rl;
  dut.i_disp_st_pc = in.disp_st_pc & VA_MASK;
  dut.i_disp_st_dec_tag = in.disp_st_dec_tag & 31;

  dut.i_ld_issue_valid = bits(in.ld_issue_valid, LD_PIPES);
  for (unsigned p = 0; p < LD_PIPES; p++) {
    dut.i_ld_issue_ldq_idx[p] = in.ld_issue_ldq_idx[p] & 63;
    dut.i_ld_issue_base[p] = in.ld_issue_base[p];
    dut.i_ld_issue_imm[p] = in.ld_issue_imm[p] & 0xfff;
    dut.i_ld_issue_size[p] = in.ld_issue_size[p] & 3;
  }
  dut.i_st_issue_valid = in.st_issue_valid;
  dut.i_st_issue_stq_idx = in.st_issue_stq_idx & 63;
  dut.i_st_issue_base = in.st_issue_base;
  dut.i_st_issue_imm = in.st_issue_imm & 0xfff;
  dut.i_st_issue_size = in.st_issue_size & 3;
  dut.i_st_data_valid = in.st_data_valid;
  dut.i_st_data_stq_idx = in.st_data_stq_idx & 63;
  dut.i_st_data = in.st_data;

  dut.i_flush_valid = in.flush_valid;
  dut.i_flush_rob_id = in.flush_rob_id;
  dut.i_flush_inclusive = in.flush_inclusive;
  dut.i_commit_ld_valid = bits(in.commit_ld_valid, LD_PIPES);
  dut.i_commit_st_valid = in.commit_st_valid;
  dut.i_rob_head = in.rob_head;

  dut.i_satp = in.satp;
  dut.i_priv = in.priv & 3;
  dut.i_sum = in.sum;
  dut.i_mxr = in.mxr;
  dut.i_sfence_valid = in.sfence_valid;
  dut.i_sfence_rs1_valid = in.sfence_rs1_valid;
  dut.i_sfence_vaddr = in.sfence_vaddr & VA_MASK;
  dut.i_sfence_rs2_valid = in.sfence_rs2_valid;
  dut.i_sfence_asid = in.sfence_asid;
}

void read_core(const Vgl_lsu &dut, LsuOutputs &out) {
  for (unsigned k = 0; k < DEC_LOADS; k++) {
    out.pred_valid[k] = (dut.o_pred_valid >> k) & 1;
    out.pred_tag[k] = dut.o_pred_tag[k];
    out.pred_value[k] = dut.o_pred_value[k];
    out.disp_ldq_idx[k] = dut.o_disp_ldq_idx[k];
  }
  out.disp_ld_ready = dut.o_disp_ld_ready;
  out.disp_st_ready = dut.o_disp_st_ready;
  out.disp_stq_idx = dut.o_disp_stq_idx;
  for (unsigned p = 0; p < LD_PIPES; p++) {
    out.ld_issue_ready[p] = (dut.o_ld_issue_ready >> p) & 1;
    out.wakeup_valid[p] = (dut.o_wakeup_valid >> p) & 1;
    out.wakeup_ptag[p] = dut.o_wakeup_ptag[p];
    out.wb_valid[p] = (dut.o_wb_valid >> p) & 1;
    out.wb_cancel[p] = (dut.o_wb_cancel >> p) & 1;
    out.wb_ptag[p] = dut.o_wb_ptag[p];
    out.wb_rob_id[p] = dut.o_wb_rob_id[p];
    out.wb_data[p] = dut.o_wb_data[p];
    out.ld_cmpl_valid[p] = (dut.o_ld_cmpl_valid >> p) & 1;
    out.ld_cmpl_rob_id[p] = dut.o_ld_cmpl_rob_id[p];
    out.ld_cmpl_exc[p] = (dut.o_ld_cmpl_exc >> p) & 1;
    out.ld_cmpl_cause[p] = dut.o_ld_cmpl_cause[p];
    out.ld_cmpl_tval[p] = dut.o_ld_cmpl_tval[p];
    out.ld_cmpl_flush_younger[p] = (dut.o_ld_cmpl_flush_younger >> p) & 1;
  }
  out.st_issue_ready = dut.o_st_issue_ready;
  out.st_data_ready = dut.o_st_data_ready;
  out.st_cmpl_valid = dut.o_st_cmpl_valid;
  out.st_cmpl_rob_id = dut.o_st_cmpl_rob_id;
  out.st_cmpl_exc = dut.o_st_cmpl_exc;
  out.st_cmpl_cause = dut.o_st_cmpl_cause;
  out.st_cmpl_tval = dut.o_st_cmpl_tval;
  out.head_cmpl_valid = dut.o_head_cmpl_valid;
  out.head_cmpl_rob_id = dut.o_head_cmpl_rob_id;
  out.head_cmpl_exc = dut.o_head_cmpl_exc;
  out.head_cmpl_cause = dut.o_head_cmpl_cause;
  out.head_cmpl_tval = dut.o_head_cmpl_tval;
  out.head_started = dut.o_head_started;
  out.head_started_rob_id = dut.o_head_started_rob_id;
  out.flush_req_valid = dut.o_flush_req_valid;
  out.flush_req_rob_id = dut.o_flush_req_rob_id;
  out.commit_st_ready = dut.o_commit_st_ready;
  out.store_path_empty = dut.o_store_path_empty;
}

void apply_link(Vgl_lsu &dut, const L2ToLsu &l2, const TlbToLsu &tlb) {
  dut.i_l2_req_credit = l2.req_credit;
  dut.i_l2_rsp_valid = l2.rsp_valid;
  dut.i_l2_rsp_op = l2.rsp_op;
  dut.i_l2_rsp_id = l2.rsp_id;
  dut.i_l2_rsp_state = l2.rsp_state;
  dut.i_l2_rsp_error = l2.rsp_error;
  dut.i_l2_rsp_beat = l2.rsp_beat;
  for (unsigned word = 0; word < 4; word++) {
    dut.i_l2_rsp_data[2 * word] = uint32_t(l2.rsp_data[word]);
    dut.i_l2_rsp_data[2 * word + 1] = uint32_t(l2.rsp_data[word] >> 32);
  }
  dut.i_l2_snp_valid = l2.snp_valid;
  dut.i_l2_snp_op = l2.snp_op;
  dut.i_l2_snp_id = l2.snp_id;
  dut.i_l2_snp_line = l2.snp_line;
  dut.i_l2_snp_colour = l2.snp_colour;
  dut.i_l2_dat_wb_credit = l2.dat_wb_credit;
  dut.i_l2_dat_snp_credit = l2.dat_snp_credit;

  dut.i_ptw_req_ready = tlb.req_ready;
  dut.i_ptw_rsp_valid = tlb.rsp_valid;
  dut.i_ptw_rsp_id = tlb.rsp_id;
  dut.i_ptw_rsp_page_fault = tlb.page_fault;
  dut.i_ptw_rsp_access_fault = tlb.access_fault;
  dut.i_ptw_rsp_ppn = tlb.ppn;
  dut.i_ptw_rsp_level = tlb.level;
  dut.i_ptw_rsp_perm = tlb.perm;
}

void read_link(const Vgl_lsu &dut, LsuToL2 &l2, LsuToTlb &tlb) {
  l2.req_valid = dut.o_l2_req_valid;
  l2.req_op = dut.o_l2_req_op;
  l2.req_id = dut.o_l2_req_id;
  l2.req_addr = dut.o_l2_req_addr;
  l2.req_colour = dut.o_l2_req_colour;
  l2.req_size = dut.o_l2_req_size;
  l2.req_wdata = dut.o_l2_req_wdata;
  l2.req_wmask = dut.o_l2_req_wmask;
  l2.rsp_credit = dut.o_l2_rsp_credit;
  l2.snp_credit = dut.o_l2_snp_credit;
  l2.dat_valid = dut.o_l2_dat_valid;
  l2.dat_op = dut.o_l2_dat_op;
  l2.dat_id = dut.o_l2_dat_id;
  l2.dat_state = dut.o_l2_dat_state;
  l2.dat_beat = dut.o_l2_dat_beat;
  for (unsigned word = 0; word < 4; word++)
    l2.dat_data[word] = uint64_t{dut.o_l2_dat_data[2 * word]} | (uint64_t{dut.o_l2_dat_data[2 * word + 1]} << 32);

  tlb.req_valid = dut.o_ptw_req_valid;
  tlb.req_id = dut.o_ptw_req_id;
  tlb.req_vpn = dut.o_ptw_req_vpn;
}

// Every ready output must be low in every reset cycle, and every valid output and credit from the
// first reset edge on
std::string reset_violation(const Vgl_lsu &dut, bool first_cycle) {
  std::string names;
  auto check = [&names](uint64_t value, const char *name) {
    if (value) names += std::string(names.empty() ? "" : ", ") + name;
  };
  check(dut.o_disp_ld_ready, "o_disp_ld_ready");
  check(dut.o_disp_st_ready, "o_disp_st_ready");
  check(dut.o_ld_issue_ready, "o_ld_issue_ready");
  check(dut.o_st_issue_ready, "o_st_issue_ready");
  check(dut.o_st_data_ready, "o_st_data_ready");
  check(dut.o_commit_st_ready, "o_commit_st_ready");
  check(dut.o_reg_ready, "o_reg_ready");
  if (first_cycle) return names;
  check(dut.o_pred_valid, "o_pred_valid");
  check(dut.o_wakeup_valid, "o_wakeup_valid");
  check(dut.o_wb_valid, "o_wb_valid");
  check(dut.o_wb_cancel, "o_wb_cancel");
  check(dut.o_ld_cmpl_valid, "o_ld_cmpl_valid");
  check(dut.o_st_cmpl_valid, "o_st_cmpl_valid");
  check(dut.o_head_cmpl_valid, "o_head_cmpl_valid");
  check(dut.o_head_started, "o_head_started");
  check(dut.o_flush_req_valid, "o_flush_req_valid");
  check(dut.o_reg_rvalid, "o_reg_rvalid");
  check(dut.o_ptw_req_valid, "o_ptw_req_valid");
  check(dut.o_l2_req_valid, "o_l2_req_valid");
  check(dut.o_l2_rsp_credit, "o_l2_rsp_credit");
  check(dut.o_l2_snp_credit, "o_l2_snp_credit");
  check(dut.o_l2_dat_valid, "o_l2_dat_valid");
  return names;
}

// Drivers of the core-side ports

class Driver {
 public:
  virtual ~Driver() = default;
  virtual void eval_inputs(const LsuOutputs &now, LsuInputs &in) = 0;
  virtual void sample_outputs(const LsuOutputs &out) = 0;
  virtual bool late_inputs(const LsuOutputs &, LsuInputs &) { return false; }
  virtual void reset() = 0;
  virtual bool done() const = 0;
  virtual bool hung() const { return false; }
  virtual uint64_t loads_committed() const = 0;
  virtual uint64_t stores_committed() const = 0;
  virtual uint64_t violations() const { return 0; }
  virtual uint64_t exposed() const { return 0; }
  virtual std::string summary() const = 0;
};

#ifdef GL_HAVE_CORE_MODEL
class CoreDriver : public Driver {
 public:
  CoreDriver(const Program &program, const CoreConfig &config) : core_(program, config) {}
  CoreModel &core() { return core_; }
  void eval_inputs(const LsuOutputs &now, LsuInputs &in) override { core_.eval_inputs(now, in); }
  void sample_outputs(const LsuOutputs &out) override { core_.sample_outputs(out); }
  bool late_inputs(const LsuOutputs &settled, LsuInputs &in) override { return core_.late_inputs(settled, in); }
  void reset() override { core_.reset(); }
  bool done() const override { return core_.done(); }
  uint64_t loads_committed() const override { return core_.stats().committed_loads; }
  uint64_t stores_committed() const override { return core_.stats().committed_stores; }
  uint64_t violations() const override { return core_.stats().violations; }
  uint64_t exposed() const override { return core_.stats().exposed_flushes; }
  std::string summary() const override { return core_.summary(); }

 private:
  CoreModel core_;
};
#endif

// Directed driver: a small in-order-commit window that sends a list of accesses straight at the
// ports, checks each at commit with the scoreboard, and takes random flushes
struct DirectedOp {
  // A hold waits like a fence and then until on_hold returns true. The second hart writes access.data
  // to the doubleword at access.addr meanwhile
  enum class Kind { access, fence, sfence, hold };
  Kind kind = Kind::access;
  MemAccess access;
  int producer = -1;  // op whose loaded value is this load's base register
  int64_t imm = 0;    // immediate of a dependent load
  // SFENCE.VMA: the address (rs1) and ASID (rs2) it names, if any. It waits like a fence, and the
  // pages it covers move to fresh frames just before it
  bool sfence_rs1 = false;
  bool sfence_rs2 = false;
  uint64_t sfence_vaddr = 0;
  // Instead of the SFENCE.VMA, a change of satp to the other of two page tables
  bool satp_switch = false;
  // A load on a mispredicted path: flushed for good a few cycles after its issue, never committed
  bool wrong_path = false;
};

struct DirectedConfig {
  unsigned window = 48;
  double flush_rate = 0;
  double hold_rate = 0;
  double early_rate = 0;
  unsigned flush_gap = 1;
  uint64_t watchdog = 5000;
  uint64_t seed = 1;
  Privilege privilege;
  bool verbose = false;
};

class DirectedCore : public Driver {
 public:
  DirectedCore(std::vector<DirectedOp> ops, const DirectedConfig &config, Scoreboard &scoreboard,
               FailureLog &failures)
      : ops_(std::move(ops)), config_(config), scoreboard_(scoreboard), failures_(failures), rng_(config.seed) {
    if (config_.window > 64) config_.window = 64;
    reset();
  }

  void reset() override {
    window_.clear();
    next_op_ = 0;
    next_rob_ = 0;
    last_progress_ = cycle_;
    last_flush_ = 0;
    flush_request_ = -1;
    checks_.clear();
    committed_values_.clear();
    decided_ = Decided{};
  }

  bool done() const override { return next_op_ >= ops_.size() && window_.empty(); }
  bool hung() const override { return hung_; }
  std::function<void(const DirectedOp &)> on_sfence;
  std::function<uint64_t()> on_satp_switch;  // returns the new satp
  std::function<bool(const DirectedOp &)> on_hold;
  uint64_t loads_committed() const override { return loads_committed_; }
  uint64_t stores_committed() const override { return stores_committed_; }

  std::string summary() const override {
    char text[240];
    std::snprintf(text, sizeof text,
                  "directed: %" PRIu64 " loads, %" PRIu64 " stores committed (%" PRIu64 " atomics), %" PRIu64
                  " expected exceptions, %" PRIu64 " retries, %" PRIu64 " flushes, %" PRIu64 " flush requests",
                  loads_committed_, stores_committed_, atomics_committed_, exceptions_, retries_, flushes_,
                  flush_requests_);
    return text;
  }

  void eval_inputs(const LsuOutputs &now, LsuInputs &in) override {
    decided_ = Decided{};
    in.satp = config_.privilege.satp;
    in.priv = uint8_t(config_.privilege.priv);
    in.sum = config_.privilege.sum;
    in.mxr = config_.privilege.mxr;
    in.rob_head = head_rob();

    if (handle_head_exception(in)) return;
    if (answer_flush_request(in)) return;
    if (random_flush(in)) return;
    commit(now, in);
    issue(in);
    dispatch(now, in);
  }

  void sample_outputs(const LsuOutputs &out) override {
    // Handshakes
    if (decided_.st_addr >= 0 && out.st_issue_ready) {
      Entry &entry = window_[size_t(decided_.st_addr)];
      entry.addr_sent = true;
      entry.addr_cycle = cycle_;
      trace("store address", entry);
    }
    if (decided_.st_data >= 0 && out.st_data_ready) {
      window_[size_t(decided_.st_data)].data_sent = true;
      trace("store data", window_[size_t(decided_.st_data)]);
    }
    for (unsigned p = 0; p < LD_PIPES; p++) {
      if (decided_.load[p] < 0 || !out.ld_issue_ready[p]) continue;
      Entry &entry = window_[size_t(decided_.load[p])];
      trace(p ? "load issue pipe 1" : "load issue pipe 0", entry);
      entry.issued = true;
      entry.issue_cycle = cycle_;
      entry.pipe = int(p);
      checks_.push_back({p, entry.ptag, cycle_, entry.rob});
    }
    if (decided_.loads && !out.disp_ld_ready) fail("dispatched loads while o_disp_ld_ready fell");
    if (decided_.store && !out.disp_st_ready) fail("dispatched a store while o_disp_st_ready fell");

    // Results
    for (unsigned p = 0; p < LD_PIPES; p++) {
      if (out.wb_valid[p]) {
        Entry *entry = find(out.wb_rob_id[p], true);
        if (!entry) {
          stray("writeback", out.wb_rob_id[p]);
        } else {
          if (out.wb_ptag[p] != entry->ptag)
            fail("writeback of rob " + std::to_string(entry->rob) + " carries ptag " + std::to_string(out.wb_ptag[p]));
          if (!entry->issued && !entry->atomic)
            fail("writeback of rob " + std::to_string(entry->rob) + " before its issue");
          entry->wb = true;
          entry->value = out.wb_data[p];
        }
      }
      if (out.ld_cmpl_valid[p]) {
        Entry *entry = find(out.ld_cmpl_rob_id[p], true);
        if (!entry) {
          stray("load completion", out.ld_cmpl_rob_id[p]);
        } else {
          complete(*entry, out.ld_cmpl_exc[p], out.ld_cmpl_cause[p], out.ld_cmpl_tval[p]);
          if (out.ld_cmpl_flush_younger[p]) fail("flush_younger on a load that used no prediction");
        }
      }
    }
    if (out.st_cmpl_valid) {
      Entry *entry = find(out.st_cmpl_rob_id, false);
      Entry *atomic = find(out.st_cmpl_rob_id, true);
      if (atomic && !atomic->atomic) atomic = nullptr;
      if (atomic) {
        if (!out.st_cmpl_exc) fail("store completion without exception for atomic rob " + std::to_string(atomic->rob));
        else complete(*atomic, out.st_cmpl_exc, out.st_cmpl_cause, out.st_cmpl_tval);
      } else if (!entry) {
        stray("store completion", out.st_cmpl_rob_id);
      } else {
        complete(*entry, out.st_cmpl_exc, out.st_cmpl_cause, out.st_cmpl_tval);
      }
    }
    if (out.head_cmpl_valid) {
      Entry *entry = find(out.head_cmpl_rob_id, true);
      if (!entry) entry = find(out.head_cmpl_rob_id, false);
      if (!entry) stray("head completion", out.head_cmpl_rob_id);
      else complete(*entry, out.head_cmpl_exc, out.head_cmpl_cause, out.head_cmpl_tval);
    }
    if (out.flush_req_valid && flush_request_ < 0) {
      Entry *entry = find(out.flush_req_rob_id, true);
      if (entry) {
        flush_request_ = int(out.flush_req_rob_id);
        flush_request_due_ = cycle_ + 1 + rng_() % 3;
      }
    }

    check_wakeups(out);

    if (!window_.empty() && cycle_ - last_progress_ > config_.watchdog) {
      fail("watchdog: no commit for " + std::to_string(config_.watchdog) + " cycles, head rob " +
           std::to_string(window_.front().rob) + " " + describe(window_.front()));
      hung_ = true;
    }
    cycle_++;
  }

 private:
  struct Entry {
    size_t op = 0;
    bool load = false;  // also set for an atomic, which takes a load lane and a store slot
    bool atomic = false;
    bool early = false;
    bool dispatched = false;
    uint8_t rob = 0;
    uint8_t ptag = 0;
    int ldq = -1;
    int stq = -1;
    uint64_t dispatch_cycle = 0;
    bool addr_sent = false;
    uint64_t addr_cycle = 0;
    bool data_sent = false;
    bool issued = false;
    uint64_t issue_cycle = 0;
    int pipe = -1;
    bool wb = false;
    uint64_t value = 0;
    bool completed = false;
    bool exc = false;
    uint8_t cause = 0;
    uint64_t tval = 0;
  };

  struct WakeupCheck {
    unsigned pipe;
    uint8_t ptag;
    uint64_t issue;
    uint8_t rob;
  };

  struct Decided {
    int st_addr = -1;
    int st_data = -1;
    int load[LD_PIPES] = {-1, -1};
    unsigned loads = 0;
    bool store = false;
  };

  void fail(const std::string &message) { failures_.fail(cycle_, "core", message); }

  bool roll(double rate) { return rate > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < rate; }

  std::string describe(const Entry &entry) const {
    const MemAccess &access = ops_[entry.op].access;
    const char *kind = entry.atomic ? "atomic" : entry.load ? "load" : "store";
    std::string text = std::string(kind) + " " + hex(access.addr) + " size " + std::to_string(access.size);
    if (!entry.dispatched) return text + " (not dispatched)";
    if (entry.load && !entry.atomic && !entry.issued) return text + " (not issued)";
    if ((!entry.load || entry.atomic) &&
        (!entry.addr_sent || (!entry.data_sent && access.kind != AccessKind::lr)))
      return text + " (address or data not sent)";
    if (!entry.completed) return text + " (not completed)";
    if (entry.load && !entry.wb) return text + " (no writeback)";
    return text;
  }

  uint8_t head_rob() const {
    for (const Entry &entry : window_)
      if (entry.dispatched) return entry.rob;
    return next_rob_;
  }

  Entry *find(uint8_t rob, bool load) {
    for (Entry &entry : window_)
      if (entry.dispatched && entry.rob == rob && entry.load == load) return &entry;
    return nullptr;
  }

  // A result for a rob id we do not hold is legal only around a flush that squashed it
  void stray(const char *what, uint8_t rob) {
    if (cycle_ <= last_flush_ + 1 && last_flush_ != 0) return;
    fail(std::string(what) + " for rob " + std::to_string(rob) + ", which holds no such access");
  }

  void trace(const char *what, const Entry &entry) const {
    if (!config_.verbose) return;
    std::printf("cycle %" PRIu64 " %s rob %u ldq %d stq %d %s\n", cycle_, what, entry.rob, entry.ldq, entry.stq,
                describe(entry).c_str());
  }

  void complete(Entry &entry, bool exc, uint8_t cause, uint64_t tval) {
    if (config_.verbose)
      std::printf("cycle %" PRIu64 " complete rob %u exc %d cause %u tval %s\n", cycle_, entry.rob, exc, cause,
                  hex(tval).c_str());
    if (entry.completed) fail("rob " + std::to_string(entry.rob) + " completes twice");
    if (entry.load && !entry.atomic && !entry.issued)
      fail("rob " + std::to_string(entry.rob) + " completes before its issue");
    entry.completed = true;
    entry.exc = exc;
    entry.cause = cause;
    entry.tval = tval;
  }

  // Squash every entry from index on; they dispatch again with the same rob ids
  void squash_from(size_t index) {
    if (config_.verbose) std::printf("cycle %" PRIu64 " flush from window index %zu\n", cycle_, index);
    std::set<uint8_t> squashed;
    for (size_t i = index; i < window_.size() && window_[i].dispatched; i++) {
      if (squashed.empty()) next_rob_ = window_[i].rob;
      squashed.insert(window_[i].rob);
      Entry fresh;
      fresh.op = window_[i].op;
      fresh.load = window_[i].load;
      fresh.atomic = window_[i].atomic;
      fresh.early = window_[i].early;
      window_[i] = fresh;
    }
    for (auto it = checks_.begin(); it != checks_.end();)
      it = squashed.count(it->rob) ? checks_.erase(it) : it + 1;
    last_flush_ = cycle_;
    flushes_++;
  }

  bool handle_head_exception(LsuInputs &in) {
    if (window_.empty()) return false;
    Entry &head = window_.front();
    if (!head.dispatched || !head.completed || !head.exc) return false;
    Observed observed;
    observed.exception = true;
    observed.cause = head.cause;
    observed.tval = head.tval;
    observed.dispatch_cycle = head.dispatch_cycle;
    Verdict verdict = scoreboard_.check_access(ops_[head.op].access, observed, "op " + std::to_string(head.op));
    in.flush_valid = true;
    in.flush_rob_id = head.rob;
    in.flush_inclusive = true;
    squash_from(0);
    if (verdict == Verdict::retry) {
      retries_++;
    } else {
      exceptions_++;
      window_.pop_front();
    }
    last_progress_ = cycle_;
    return true;
  }

  bool answer_flush_request(LsuInputs &in) {
    if (flush_request_ < 0 || cycle_ < flush_request_due_) return false;
    uint8_t rob = uint8_t(flush_request_);
    flush_request_ = -1;
    for (size_t i = 0; i < window_.size(); i++) {
      if (!window_[i].dispatched || window_[i].rob != rob || !window_[i].load) continue;
      in.flush_valid = true;
      in.flush_rob_id = rob;
      in.flush_inclusive = true;
      squash_from(i);
      flush_requests_++;
      return true;
    }
    return false;
  }

  bool random_flush(LsuInputs &in) {
    if (!roll(config_.flush_rate)) return false;
    size_t dispatched = 0;
    while (dispatched < window_.size() && window_[dispatched].dispatched) dispatched++;
    if (dispatched < 2) return false;
    size_t keep = rng_() % (dispatched - 1);  // flush everything younger than entry keep
    in.flush_valid = true;
    in.flush_rob_id = window_[keep].rob;
    in.flush_inclusive = false;
    squash_from(keep + 1);
    return true;
  }

  void commit(const LsuOutputs &now, LsuInputs &in) {
    if (roll(config_.hold_rate)) return;
    if (!window_.empty() && window_.front().dispatched && ops_[window_.front().op].wrong_path) {
      flush_wrong_path(in);
      return;
    }
    unsigned loads = 0;
    bool store = false;
    size_t count = 0;
    for (Entry &entry : window_) {
      if (!entry.dispatched || !entry.completed || entry.exc) break;
      // a load named by a flush request is flushed, never committed
      bool requested = (now.flush_req_valid && now.flush_req_rob_id == entry.rob) || flush_request_ == int(entry.rob);
      if (entry.load && requested) break;
      const MemAccess &access = ops_[entry.op].access;
      Observed observed;
      observed.dispatch_cycle = entry.dispatch_cycle;
      if (entry.atomic) {
        if (!entry.wb || loads == LD_PIPES || store || !now.commit_st_ready) break;
        observed.has_value = true;
        observed.value = entry.value;
        in.commit_ld_valid[loads++] = true;
        in.commit_st_valid = true;
        store = true;
        loads_committed_++;
        stores_committed_++;
        atomics_committed_++;
      } else if (entry.load) {
        if (!entry.wb || loads == LD_PIPES) break;
        observed.has_value = true;
        observed.value = entry.value;
        in.commit_ld_valid[loads++] = true;
        loads_committed_++;
        committed_values_[entry.op] = entry.value;
      } else {
        if (store || !now.commit_st_ready) break;
        in.commit_st_valid = true;
        store = true;
        stores_committed_++;
      }
      if (config_.verbose)
        std::printf("cycle %" PRIu64 " commit rob %u %s value %s\n", cycle_, entry.rob, describe(entry).c_str(),
                    hex(entry.value).c_str());
      scoreboard_.check_access(access, observed, "op " + std::to_string(entry.op));
      count++;
    }
    for (size_t i = 0; i < count; i++) window_.pop_front();
    if (count) last_progress_ = cycle_;
  }

  bool older_store_addresses_known(size_t index) const {
    for (size_t i = 0; i < index; i++)
      if ((!window_[i].load || window_[i].atomic) && (!window_[i].addr_sent || window_[i].addr_cycle >= cycle_))
        return false;
    return true;
  }

  // Value of a producer load, if it has written back before this cycle
  bool producer_value(int producer, uint64_t &value) const {
    for (const Entry &entry : window_) {
      if (int(entry.op) != producer) continue;
      if (!entry.dispatched || !entry.wb) return false;
      value = entry.value;
      return true;
    }
    auto found = committed_values_.find(size_t(producer));
    if (found == committed_values_.end()) return false;
    value = found->second;
    return true;
  }

  void issue(LsuInputs &in) {
    // Store address, oldest first; store data in any order
    for (size_t i = 0; i < window_.size(); i++) {
      Entry &entry = window_[i];
      if (!entry.dispatched) break;
      if ((entry.load && !entry.atomic) || entry.addr_sent) continue;
      if (roll(config_.hold_rate)) break;
      const MemAccess &access = ops_[entry.op].access;
      int64_t imm = int64_t(rng_() % 4096) - 2048;
      in.st_issue_valid = true;
      in.st_issue_stq_idx = uint8_t(entry.stq);
      in.st_issue_base = access.addr - uint64_t(imm);
      in.st_issue_imm = uint16_t(imm) & 0xfff;
      in.st_issue_size = size_code(access.size);
      decided_.st_addr = int(i);
      break;
    }
    std::vector<size_t> data_candidates;
    for (size_t i = 0; i < window_.size(); i++) {
      if (!window_[i].dispatched) break;
      bool lr = ops_[window_[i].op].access.kind == AccessKind::lr;
      if ((!window_[i].load || window_[i].atomic) && !lr && !window_[i].data_sent) data_candidates.push_back(i);
    }
    if (!data_candidates.empty() && !roll(config_.hold_rate)) {
      size_t i = data_candidates[rng_() % std::min<size_t>(data_candidates.size(), 3)];
      const MemAccess &access = ops_[window_[i].op].access;
      in.st_data_valid = true;
      in.st_data_stq_idx = uint8_t(window_[i].stq);
      in.st_data = access.data;
      decided_.st_data = int(i);
    }

    // Loads, oldest ready first, one per pipe
    unsigned pipe = rng_() % LD_PIPES;
    for (size_t i = 0; i < window_.size(); i++) {
      Entry &entry = window_[i];
      if (!entry.dispatched) break;
      if (!entry.load || entry.atomic || entry.issued) continue;
      if (decided_.load[0] == int(i) || decided_.load[1] == int(i)) continue;
      if (!entry.early && !older_store_addresses_known(i)) break;
      const DirectedOp &op = ops_[entry.op];
      uint64_t base = 0;
      int64_t imm = 0;
      if (op.producer >= 0) {
        uint64_t value = 0;
        if (!producer_value(op.producer, value)) continue;
        base = value;
        imm = op.imm;
      } else {
        imm = int64_t(rng_() % 4096) - 2048;
        base = op.access.addr - uint64_t(imm);
      }
      if (roll(config_.hold_rate)) continue;
      unsigned chosen = decided_.load[pipe] < 0 ? pipe : pipe ^ 1;
      if (decided_.load[chosen] >= 0) break;
      in.ld_issue_valid[chosen] = true;
      in.ld_issue_ldq_idx[chosen] = uint8_t(entry.ldq);
      in.ld_issue_base[chosen] = base;
      in.ld_issue_imm[chosen] = uint16_t(imm) & 0xfff;
      in.ld_issue_size[chosen] = size_code(op.access.size);
      decided_.load[chosen] = int(i);
      if (decided_.load[0] >= 0 && decided_.load[1] >= 0) break;
    }
  }

  static uint8_t size_code(unsigned size) { return size == 1 ? 0 : size == 2 ? 1 : size == 4 ? 2 : 3; }

  void dispatch(const LsuOutputs &now, LsuInputs &in) {
    if (last_flush_ && cycle_ <= last_flush_ + config_.flush_gap) return;

    // Fill the window from the op list; fences wait for an empty window and store path
    while (next_op_ < ops_.size() && window_.size() < config_.window) {
      const DirectedOp &op = ops_[next_op_];
      if (op.kind == DirectedOp::Kind::fence) {
        if (!window_.empty() || !now.store_path_empty) break;
        next_op_++;
        continue;
      }
      if (op.kind == DirectedOp::Kind::hold) {
        if (!window_.empty() || !now.store_path_empty || (on_hold && !on_hold(op))) break;
        next_op_++;
        last_progress_ = cycle_;
        continue;
      }
      if (op.kind == DirectedOp::Kind::sfence) {
        if (!window_.empty() || !now.store_path_empty) break;
        next_op_++;
        if (op.satp_switch) {
          if (on_satp_switch) config_.privilege.satp = on_satp_switch();
          in.satp = config_.privilege.satp;
          return;
        }
        if (on_sfence) on_sfence(op);
        in.sfence_valid = true;
        in.sfence_rs1_valid = op.sfence_rs1;
        in.sfence_vaddr = op.sfence_vaddr;
        in.sfence_rs2_valid = op.sfence_rs2;
        in.sfence_asid = uint16_t(config_.privilege.satp >> 44);
        return;
      }
      Entry entry;
      entry.op = next_op_++;
      entry.atomic = op.access.kind == AccessKind::amo || op.access.kind == AccessKind::lr ||
                     op.access.kind == AccessKind::sc;
      entry.load = op.access.kind == AccessKind::load || entry.atomic;
      entry.early = roll(config_.early_rate);
      window_.push_back(entry);
    }
    if (roll(config_.hold_rate)) return;

    unsigned lane = 0;
    bool store = false;
    for (Entry &entry : window_) {
      if (entry.dispatched) continue;
      const MemAccess &access = ops_[entry.op].access;
      if (entry.atomic) {
        if (lane == DEC_LOADS || !now.disp_ld_ready || store || !now.disp_st_ready) break;
        uint8_t kind = access.kind == AccessKind::lr   ? ATOMIC_LR
                       : access.kind == AccessKind::sc ? ATOMIC_SC
                                                       : ATOMIC_AMO;
        uint8_t amo = access.kind == AccessKind::amo ? AMO_OP_CODES[unsigned(access.amo)] : 0;
        in.disp_ld_valid[lane] = true;
        in.disp_ld_rob_id[lane] = next_rob_;
        in.disp_ld_has_dest[lane] = true;
        in.disp_ld_ptag[lane] = next_rob_;
        in.disp_ld_size[lane] = size_code(access.size);
        in.disp_ld_signed[lane] = true;
        in.disp_ld_atomic[lane] = kind;
        in.disp_ld_amo_op[lane] = amo;
        in.disp_ld_pc[lane] = 0x1000 + 4 * entry.op;
        in.disp_st_older[lane] = false;
        entry.ldq = now.disp_ldq_idx[lane];
        lane++;
        decided_.loads++;
        in.disp_st_valid = true;
        in.disp_st_rob_id = next_rob_;
        in.disp_st_size = size_code(access.size);
        in.disp_st_atomic = kind;
        in.disp_st_amo_op = amo;
        in.disp_st_pc = 0x1000 + 4 * entry.op;
        entry.stq = now.disp_stq_idx;
        store = true;
        decided_.store = true;
      } else if (entry.load) {
        if (lane == DEC_LOADS || !now.disp_ld_ready) break;
        in.disp_ld_valid[lane] = true;
        in.disp_ld_rob_id[lane] = next_rob_;
        in.disp_ld_has_dest[lane] = true;
        in.disp_ld_ptag[lane] = next_rob_;
        in.disp_ld_size[lane] = size_code(access.size);
        in.disp_ld_signed[lane] = access.sign;
        in.disp_ld_pc[lane] = 0x1000 + 4 * entry.op;
        in.disp_st_older[lane] = store;
        entry.ldq = now.disp_ldq_idx[lane];
        lane++;
        decided_.loads++;
      } else {
        if (store || !now.disp_st_ready) break;
        in.disp_st_valid = true;
        in.disp_st_rob_id = next_rob_;
        in.disp_st_size = size_code(access.size);
        in.disp_st_pc = 0x1000 + 4 * entry.op;
        entry.stq = now.disp_stq_idx;
        store = true;
        decided_.store = true;
      }
      entry.dispatched = true;
      entry.rob = next_rob_;
      entry.ptag = next_rob_;
      entry.dispatch_cycle = scoreboard_.cycle();
      trace("dispatch", entry);
      next_rob_++;
    }
  }

  // A wrong-path load at the head leaves once it has had the cycles to miss the DTLB and ask for its
  // walk, which it leaves in flight
  void flush_wrong_path(LsuInputs &in) {
    constexpr uint64_t MISS_CYCLES = 4;
    Entry &head = window_.front();
    if (!head.issued || cycle_ < head.issue_cycle + MISS_CYCLES) return;
    in.flush_valid = true;
    in.flush_rob_id = head.rob;
    in.flush_inclusive = true;
    squash_from(0);
    window_.pop_front();
    last_progress_ = cycle_;
  }

  // Wakeup in t+1 and exactly one of writeback or cancel in t+3 on the issuing pipe
  void check_wakeups(const LsuOutputs &out) {
    for (auto it = checks_.begin(); it != checks_.end();) {
      uint64_t age = cycle_ - it->issue;
      if (age == 1 && (!out.wakeup_valid[it->pipe] || out.wakeup_ptag[it->pipe] != it->ptag))
        fail("no wakeup on pipe " + std::to_string(it->pipe) + " one cycle after the issue of rob " +
             std::to_string(it->rob));
      if (age == 3) {
        bool wb = out.wb_valid[it->pipe];
        bool cancel = out.wb_cancel[it->pipe];
        if (wb == cancel)
          fail(std::string(wb ? "both writeback and cancel" : "neither writeback nor cancel") + " on pipe " +
               std::to_string(it->pipe) + " three cycles after the issue of rob " + std::to_string(it->rob));
        else if (wb && out.wb_ptag[it->pipe] != it->ptag)
          fail("writeback three cycles after the issue of rob " + std::to_string(it->rob) + " carries ptag " +
               std::to_string(out.wb_ptag[it->pipe]));
        it = checks_.erase(it);
        continue;
      }
      ++it;
    }
  }

  std::vector<DirectedOp> ops_;
  DirectedConfig config_;
  Scoreboard &scoreboard_;
  FailureLog &failures_;
  std::mt19937_64 rng_;
  std::deque<Entry> window_;
  std::vector<WakeupCheck> checks_;
  std::map<size_t, uint64_t> committed_values_;
  Decided decided_;
  size_t next_op_ = 0;
  uint8_t next_rob_ = 0;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t last_flush_ = 0;
  int flush_request_ = -1;
  uint64_t flush_request_due_ = 0;
  uint64_t loads_committed_ = 0;
  uint64_t stores_committed_ = 0;
  uint64_t atomics_committed_ = 0;
  uint64_t exceptions_ = 0;
  uint64_t retries_ = 0;
  uint64_t flushes_ = 0;
  uint64_t flush_requests_ = 0;
  bool hung_ = false;
};

// Load-to-use on dependent chains, seen at the ports: a load issued with a base equal to the data
// of a load that wrote back three cycles after its own issue (a first-pass hit)
class ChainObserver {
 public:
  void clock(uint64_t cycle, const LsuInputs &in, const LsuOutputs &out) {
    for (unsigned p = 0; p < LD_PIPES; p++)
      if (out.wb_valid[p] && cycle >= 3 && issued_at_[p][(cycle - 3) % 8] == cycle - 3)
        hits_.push_back({cycle, out.wb_data[p]});
    for (unsigned p = 0; p < LD_PIPES; p++) {
      if (!in.ld_issue_valid[p] || !out.ld_issue_ready[p]) continue;
      issued_at_[p][cycle % 8] = cycle;
      for (auto hit = hits_.rbegin(); hit != hits_.rend(); ++hit) {
        if (hit->data != in.ld_issue_base[p]) continue;
        sum_ += cycle - (hit->cycle - 3);
        count_++;
        break;
      }
    }
    while (!hits_.empty() && hits_.front().cycle + 64 < cycle) hits_.pop_front();
  }

  double average() const { return count_ ? double(sum_) / double(count_) : 0; }
  uint64_t count() const { return count_; }

 private:
  struct Hit {
    uint64_t cycle;
    uint64_t data;
  };
  std::deque<Hit> hits_;
  uint64_t issued_at_[LD_PIPES][8] = {};
  uint64_t sum_ = 0;
  uint64_t count_ = 0;
};

// Directed tests: each builds its op list and names the VA range it touches

struct DirectedTest {
  std::vector<DirectedOp> ops;
  uint64_t va_begin = DIRECTED_BASE;
  uint64_t va_end = DIRECTED_BASE;
  std::vector<std::pair<uint64_t, uint64_t>> pointers;  // VA, value written before the run
  std::vector<std::pair<uint64_t, uint64_t>> aliases;   // VA page mapped onto the PA of another VA page
  uint64_t credit_hold_va = 0;  // --credit-hold applies to the first request for this line
  std::vector<std::pair<uint64_t, uint8_t>> pages;      // 4 KiB VA page and its leaf permissions
};

DirectedOp load_op(uint64_t va, unsigned size, bool sign = false, int producer = -1) {
  DirectedOp op;
  op.access.kind = AccessKind::load;
  op.access.addr = va;
  op.access.size = size;
  op.access.sign = sign;
  op.producer = producer;
  return op;
}

DirectedOp store_op(uint64_t va, unsigned size, uint64_t data) {
  DirectedOp op;
  op.access.kind = AccessKind::store;
  op.access.addr = va;
  op.access.size = size;
  op.access.data = size == 8 ? data : data & ((uint64_t{1} << (8 * size)) - 1);
  return op;
}

DirectedOp atomic_op(AccessKind kind, uint64_t va, unsigned size, uint64_t data) {
  DirectedOp op;
  op.access.kind = kind;
  op.access.addr = va;
  op.access.size = size;
  op.access.sign = true;
  op.access.data = data;
  op.access.amo = kind == AccessKind::amo ? AmoOp::add : AmoOp::none;
  return op;
}

DirectedOp fence_op() {
  DirectedOp op;
  op.kind = DirectedOp::Kind::fence;
  return op;
}

DirectedOp hold_op(uint64_t va, uint64_t data) {
  DirectedOp op;
  op.kind = DirectedOp::Kind::hold;
  op.access.kind = AccessKind::store;
  op.access.addr = va;
  op.access.size = 8;
  op.access.data = data;
  return op;
}

// Lines met under more than one colour, and sets that every miss evicts from
bool build_colour_test(const std::string &name, const Options &options, std::mt19937_64 &rng, DirectedTest &test) {
  uint64_t base = DIRECTED_BASE;
  auto sizes = [&rng]() { return 1u << (rng() % 4); };

  if (name == "wbb_alias") {
    // L is dirty under colour 1 and missed under colour 2 while the only request credit is held. The
    // fourth line of L's colour-1 set then evicts it, so L is in the write-back buffer before its
    // colour-2 read can go out
    uint64_t page = base + 0x1000;
    uint64_t alias = base + 0x6000;
    uint64_t line = 0x140;
    uint64_t l_c1 = page + line;
    uint64_t l_c2 = alias + line;
    uint64_t other = base + 0x3200;
    auto way = [&](unsigned k) { return page + 0x4000 * uint64_t(k) + line; };
    test.aliases.push_back({alias, page});
    test.credit_hold_va = other;

    test.ops.push_back(store_op(l_c1, 8, rng()));
    test.ops.push_back(fence_op());
    for (unsigned k = 1; k <= 3; k++) test.ops.push_back(load_op(way(k) + 8 * k, 8));
    test.ops.push_back(fence_op());
    for (unsigned k = 1; k <= 3; k++) test.ops.push_back(load_op(way(k), 8));
    test.ops.push_back(fence_op());

    test.ops.push_back(load_op(other, 8));
    test.ops.push_back(fence_op());

    // Hits between the two misses keep them in separate cycles and leave L the PLRU way
    test.ops.push_back(load_op(l_c2 + 8, 8));
    for (unsigned k = 0; k < 6; k++) test.ops.push_back(load_op(way(1 + k % 3) + 16, 8));
    test.ops.push_back(load_op(way(4), 8));
    test.ops.push_back(fence_op());

    test.ops.push_back(store_op(l_c2 + 24, 8, rng()));
    test.ops.push_back(fence_op());
    test.ops.push_back(hold_op(l_c2 + 16, rng()));
    test.ops.push_back(load_op(l_c2 + 16, 8));
    test.ops.push_back(load_op(l_c2 + 24, 8));
    test.ops.push_back(load_op(l_c1, 8));
    test.ops.push_back(load_op(l_c1 + 16, 8));
    test.ops.push_back(fence_op());
    test.va_end = base + 0x12000;
    return true;
  }

  if (name == "alias_colours") {
    // Eight pages, each mapped under all four colours. Two lines of each page put eight tags into
    // every set they use, so dirty lines are evicted while the same line misses under another colour
    unsigned pages = 8;
    for (unsigned p = 0; p < pages; p++)
      for (unsigned colour = 1; colour < 4; colour++)
        test.aliases.push_back({base + 0x4000 * uint64_t(p) + 0x1000 * colour, base + 0x4000 * uint64_t(p)});
    for (unsigned i = 0; i < options.ops; i++) {
      uint64_t va = base + 0x4000 * (rng() % pages) + 0x1000 * (rng() % 4) + 64 * (rng() % 2);
      unsigned size = sizes();
      va += (rng() % (64 / size)) * size;
      unsigned roll = unsigned(rng() % 100);
      if (roll < 2) test.ops.push_back(fence_op());
      else if (roll < 45) test.ops.push_back(store_op(va, size, rng()));
      else test.ops.push_back(load_op(va, size, rng() % 2));
    }
    test.va_end = base + 0x4000 * uint64_t(pages);
    return true;
  }

  if (name == "set_churn") {
    // Loads to three sets with twelve tags each, so that every miss evicts
    for (unsigned i = 0; i < options.ops; i++) {
      unsigned size = sizes();
      uint64_t va = base + 64 * (rng() % 3) + 0x4000 * (rng() % 12) + (rng() % (64 / size)) * size;
      test.ops.push_back(load_op(va, size, rng() % 2));
    }
    test.va_end = base + 0x4000 * 12;
    return true;
  }
  return false;
}

DirectedTest build_directed(const Options &options, std::mt19937_64 &rng) {
  DirectedTest test;
  const std::string &name = options.directed;
  uint64_t base = DIRECTED_BASE;
  auto sizes = [&rng]() { return 1u << (rng() % 4); };
  // One round of the fence lists: random loads and stores on the first pages of the region
  auto random_round = [&](unsigned pages) {
    for (unsigned i = 0; i < std::max(1u, options.ops / 16); i++) {
      unsigned size = sizes();
      uint64_t va = base + 0x1000 * (rng() % pages) + 64 * (rng() % 64) + (rng() % (64 / size)) * size;
      if (rng() % 100 < 40) test.ops.push_back(store_op(va, size, rng()));
      else test.ops.push_back(load_op(va, size, rng() % 2));
    }
  };

  if (name == "smoke") {
    test.ops.push_back(load_op(base, 8));
    test.ops.push_back(store_op(base, 8, 0x1122334455667788ull));
    test.ops.push_back(load_op(base, 8));
    test.ops.push_back(store_op(base + 8, 4, 0x80000001));
    test.ops.push_back(load_op(base + 8, 4, true));
    test.ops.push_back(load_op(base + 8, 4, false));
    test.ops.push_back(store_op(base + 17, 1, 0xa5));
    test.ops.push_back(load_op(base + 16, 2, true));
    test.ops.push_back(load_op(base + 17, 1, false));
    test.ops.push_back(fence_op());
    for (unsigned line = 0; line < 8; line++) test.ops.push_back(load_op(base + 64 * line + 8 * line, 8));
    test.ops.push_back(load_op(base + 7, 2));  // crosses a doubleword: misaligned
    test.ops.push_back(store_op(base + 62, 4, 0xdeadbeef));  // crosses a line: misaligned
    test.ops.push_back(load_op(base + 2, 4, true));          // inside one doubleword: legal
    test.ops.push_back(fence_op());
    for (unsigned line = 0; line < 8; line++) test.ops.push_back(load_op(base + 64 * line, 8));
    test.va_end = base + 64 * 16;
  } else if (name == "random") {
    // Lines spaced 4 KiB apart fall in four sets per colour; with more than four per set they evict
    unsigned lines = std::max(2u, options.lines);
    std::vector<uint64_t> line_va;
    for (unsigned i = 0; i < lines; i++) line_va.push_back(base + (i % 8) * 64 + (i / 8) * 0x1000);
    for (unsigned i = 0; i < options.ops; i++) {
      uint64_t line = line_va[rng() % lines];
      unsigned size = sizes();
      uint64_t offset = (rng() % (64 / size)) * size;
      unsigned roll = unsigned(rng() % 100);
      if (roll < 2) offset = 8 * (rng() % 7) + 8 - (size > 1 ? size / 2 : 1);  // occasional crossing
      if (roll < 2 && size == 1) size = 2;
      if (roll >= 2 && roll < 3) {
        test.ops.push_back(fence_op());
        continue;
      }
      if (roll < 45) test.ops.push_back(store_op(line + offset, size, rng()));
      else test.ops.push_back(load_op(line + offset, size, rng() % 2));
    }
    test.va_end = base + (lines / 8 + 1) * 0x1000;
  } else if (name == "miss_stream") {
    // One doubleword load per line, rotating through the line, over twice the cache size
    unsigned lines = options.lines > 64 ? options.lines : 4096;
    for (unsigned i = 0; i < lines; i++) test.ops.push_back(load_op(base + 64 * uint64_t(i) + 8 * (i % 8), 8));
    test.va_end = base + 64 * uint64_t(lines);
  } else if (name == "dual_miss") {
    // Pairs of loads to one missing line, same cycle or neighbouring cycles
    unsigned lines = options.lines > 64 ? options.lines : 512;
    for (unsigned i = 0; i < lines; i++) {
      uint64_t line = base + 64 * uint64_t(i);
      test.ops.push_back(load_op(line + 8 * (rng() % 8), 8));
      test.ops.push_back(load_op(line + 8 * (rng() % 8), 4, true));
      if (rng() % 4 == 0) test.ops.push_back(load_op(line + 8 * (rng() % 8), 2));
    }
    test.va_end = base + 64 * uint64_t(lines);
  } else if (name == "chain") {
    // Pointer chase through lines that stay in the L1 after the first pass
    unsigned nodes = 64;
    for (unsigned i = 0; i < nodes; i++) {
      uint64_t node = base + 64 * uint64_t(i) + 8 * (i % 8);
      uint64_t next = base + 64 * uint64_t((i + 1) % nodes) + 8 * ((i + 1) % 8);
      test.pointers.push_back({node, next});
    }
    for (unsigned i = 0; i < nodes; i++) test.ops.push_back(load_op(test.pointers[i].first, 8));
    test.ops.push_back(fence_op());
    int producer = -1;
    for (unsigned round = 0; round < std::max(1u, options.ops / nodes); round++) {
      for (unsigned i = 0; i < nodes; i++) {
        test.ops.push_back(load_op(test.pointers[i].first, 8, false, producer));
        test.ops.back().imm = 0;
        producer = int(test.ops.size() - 1);
      }
    }
    test.va_end = base + 64 * uint64_t(nodes);
  } else if (name == "evict_dirty") {
    // More lines of one set than it has ways (twelve unless --lines gives 32 or fewer): store
    // misses evict, and later ones evict dirty lines
    unsigned lines = options.lines <= 32 ? options.lines : 12;
    for (unsigned round = 0; round < 4; round++) {
      for (unsigned i = 0; i < lines; i++)
        test.ops.push_back(store_op(base + 0x4000 * uint64_t(i) + 8 * round, 8, rng()));
      for (unsigned i = 0; i < lines; i++) test.ops.push_back(load_op(base + 0x4000 * uint64_t(i) + 8 * round, 8));
    }
    test.va_end = base + 0x4000 * uint64_t(lines);
  } else if (name == "store_stream") {
    // Copy-like traffic: every line is written whole and later evicted dirty
    unsigned lines = options.lines > 64 ? options.lines : 2048;
    for (unsigned i = 0; i < lines; i++) {
      uint64_t line = base + 64 * uint64_t(i);
      test.ops.push_back(load_op(line + 0x10'0000, 8));
      for (unsigned dw = 0; dw < 8; dw++) test.ops.push_back(store_op(line + 8 * dw, 8, rng()));
    }
    test.va_end = base + 0x10'0000 + 64 * uint64_t(lines);
  } else if (name == "bank_stream") {
    // Two loads and one store per group, each to its own bank, in lines that stay in the L1
    unsigned groups = std::max(64u, options.ops / 3);
    for (unsigned i = 0; i < 64; i++) test.ops.push_back(load_op(base + 64 * uint64_t(i), 8));
    for (unsigned i = 0; i < 64; i++) test.ops.push_back(store_op(base + 0x1000 + 64 * uint64_t(i), 8, 0));
    test.ops.push_back(fence_op());
    for (unsigned g = 0; g < groups; g++) {
      uint64_t line = base + 64 * uint64_t(g % 64);
      unsigned bank = (g * 3) % 8;
      test.ops.push_back(load_op(line + 8 * bank, 8));
      test.ops.push_back(load_op(line + 8 * ((bank + 1) % 8), 8));
      test.ops.push_back(store_op(base + 0x1000 + 64 * uint64_t(g % 64) + 8 * ((bank + 2) % 8), 8, rng()));
    }
    test.va_end = base + 0x2000;
  } else if (name == "fill_error") {
    // The harness puts errors on the first GrantData beats; the loads waiting on them fault and run again
    for (unsigned i = 0; i < 32; i++) {
      test.ops.push_back(load_op(base + 64 * uint64_t(i), 8));
      test.ops.push_back(load_op(base + 64 * uint64_t(i) + 8, 8));
    }
    test.va_end = base + 64 * 32;
  } else if (name == "pma_fault") {
    // No PMA region behind these addresses in Bare mode: precise access faults
    uint64_t hole = 0x80'0000'0000ull;
    test.ops.push_back(load_op(base, 8));
    test.ops.push_back(load_op(hole, 8));
    test.ops.push_back(store_op(hole + 8, 8, 1));
    test.ops.push_back(load_op(base + 8, 8));
    test.va_end = base + 64;
  } else if (name == "ownership_error") {
    // One store per line, each drained on its own; the harness errors the first ownership grant
    for (unsigned i = 0; i < 8; i++) {
      test.ops.push_back(store_op(base + 0x440 * uint64_t(i), 8, rng()));
      test.ops.push_back(fence_op());
    }
    for (unsigned i = 0; i < 8; i++) test.ops.push_back(load_op(base + 0x440 * uint64_t(i) + 0x1000 * 4, 8));
    test.va_end = base + 0x6000;
  } else if (name == "alias") {
    // Each data page is also mapped one page higher in VA, so its lines appear under two colours
    unsigned pages = 4;
    uint64_t alias_base = base + 0x10'1000;
    for (unsigned page = 0; page < pages; page++)
      test.aliases.push_back({alias_base + 0x1000 * uint64_t(page), base + 0x1000 * uint64_t(page)});
    for (unsigned i = 0; i < options.ops; i++) {
      uint64_t page = rng() % pages;
      uint64_t line = (rng() % 8) * 64;
      unsigned size = sizes();
      uint64_t offset = (rng() % (64 / size)) * size;
      uint64_t va = ((rng() % 2) ? alias_base : base) + 0x1000 * page + line + offset;
      if (rng() % 100 < 40) test.ops.push_back(store_op(va, size, rng()));
      else test.ops.push_back(load_op(va, size, rng() % 2));
    }
    test.va_end = base + 0x1000 * pages;
  } else if (name == "own_colour_livelock") {
    // The first page is also mapped under colours 1, 2 and 3. Each round asks for ownership of a new
    // line through colour 3, by an AMO, an LR, or a store that an AMO to the second page follows, and
    // younger loads read the line through colours 1 and 2 in turn
    auto colour_va = [base](unsigned colour, uint64_t offset) {
      return colour ? base + 0x10'0000 + 0x1000 * uint64_t(colour) + offset : base + offset;
    };
    for (unsigned colour = 1; colour < 4; colour++) test.aliases.push_back({colour_va(colour, 0), base});
    unsigned rounds = std::max(3u, options.ops);
    for (unsigned round = 0; round < rounds; round++) {
      uint64_t line = 64 * uint64_t(round % 64);
      uint64_t dw = 8 * (rng() % 8);
      unsigned form = round % 3;
      if (form == 0) {
        test.ops.push_back(atomic_op(AccessKind::amo, colour_va(3, line + dw), 8, rng() % 256));
      } else if (form == 1) {
        test.ops.push_back(atomic_op(AccessKind::lr, colour_va(3, line + dw), 8, 0));
      } else {
        test.ops.push_back(store_op(colour_va(3, line + dw), 8, rng()));
        test.ops.push_back(atomic_op(AccessKind::amo, base + 0x1000 + line, 8, 1));
      }
      unsigned loads = 2 + unsigned(rng() % 7);
      for (unsigned load = 0; load < loads; load++)
        test.ops.push_back(load_op(colour_va(1 + load % 2, line + 8 * (rng() % 8)), 8));
      test.ops.push_back(fence_op());
    }
    test.va_end = base + 0x2000;
  } else if (name == "sfence") {
    // Rounds of random accesses on eight pages, each ended by an SFENCE.VMA of one form in turn: all,
    // by address, by ASID, and by ASID and address. The pages that the form covers move just before it
    unsigned pages = 8;
    for (unsigned round = 0; round < 16; round++) {
      random_round(pages);
      DirectedOp sfence;
      sfence.kind = DirectedOp::Kind::sfence;
      sfence.sfence_rs1 = round % 2 == 1;
      sfence.sfence_rs2 = round % 4 >= 2;
      sfence.sfence_vaddr = base + 0x1000 * (rng() % pages) + 8 * (rng() % 512);
      test.ops.push_back(sfence);
    }
    test.va_end = base + 0x1000 * pages;
  } else if (name == "satp_switch") {
    // The same rounds, each ended by a change of satp between two page tables whose frames differ. Just
    // before the change, a wrong-path load of a ninth page, which no round touches, leaves its walk in
    // flight
    unsigned pages = 8;
    for (unsigned round = 0; round < 16; round++) {
      random_round(pages);
      DirectedOp wrong = load_op(base + 0x1000 * pages + 8 * (rng() % 512), 8);
      wrong.wrong_path = true;
      test.ops.push_back(wrong);
      DirectedOp change;
      change.kind = DirectedOp::Kind::sfence;
      change.satp_switch = true;
      test.ops.push_back(change);
    }
    test.va_end = base + 0x1000 * (pages + 1);
  } else if (name == "reuse") {
    // Every line of a contiguous range loaded, then loaded again after a fence. Up to 64 KiB, each set
    // holds at most four of the lines, so the second pass must hit
    unsigned lines = options.lines > 64 ? options.lines : 1024;
    for (unsigned pass = 0; pass < 2; pass++) {
      for (unsigned i = 0; i < lines; i++) test.ops.push_back(load_op(base + 64 * uint64_t(i) + 8 * (i % 8), 8));
      test.ops.push_back(fence_op());
    }
    test.va_end = base + 64 * uint64_t(lines);
  } else if (name == "merge9") {
    // Nine loads to each new line, so that one miss gathers eight secondary misses
    unsigned lines = options.lines > 64 ? options.lines : 256;
    for (unsigned i = 0; i < lines; i++)
      for (unsigned load = 0; load < 9; load++)
        test.ops.push_back(load_op(base + 64 * uint64_t(i) + 8 * (load % 8), 8));
    test.va_end = base + 64 * uint64_t(lines);
  } else if (name == "io_stores") {
    // Doubleword stores to the I/O region, one WriteNC at a time, so commits wait and the STQ fills;
    // loads of the same doublewords in between. The FIFO register at offset 0x100 is left out
    uint64_t io = 0x40'0000'0200ull;
    for (unsigned i = 0; i < options.ops; i++) {
      uint64_t va = io + 8 * (rng() % 32);
      if (i % 64 == 63) test.ops.push_back(load_op(va, 8));
      else test.ops.push_back(store_op(va, 8, rng()));
    }
    test.va_end = base + 64;
  } else if (name == "noncanonical") {
    // Random traffic on eight lines, and among it accesses whose bits 63:48 (or 63:38 under Sv39)
    // do not repeat the top bit of the address space: page faults under translation, access faults
    // without. The last pattern is canonical in Sv48 and unmapped
    const uint64_t upper[] = {uint64_t{1} << 63, 0xffff'0000'0000'0000ull, uint64_t{1} << 48,
                              0x00ff'0000'0000'0000ull, 0x0000'8000'0000'0000ull, 0x0000'0040'0000'0000ull,
                              0x7fff'8000'0000'0000ull, 0xffff'8000'0000'0000ull};
    for (unsigned i = 0; i < options.ops; i++) {
      unsigned size = sizes();
      uint64_t offset = (rng() % (64 / size)) * size;
      uint64_t va = base + 64 * (rng() % 8) + offset;
      if (rng() % 4 == 0) va |= upper[rng() % (sizeof upper / sizeof upper[0])];
      if (rng() % 100 < 40) test.ops.push_back(store_op(va, size, rng()));
      else test.ops.push_back(load_op(va, size, rng() % 2));
    }
    test.va_end = base + 64 * 8;
  } else if (name == "misaligned_atomic" || name == "misaligned_atomic_recorded") {
    // Word atomics aligned to 1, 2 or 3 bytes inside one doubleword, one at a time: on a read-only
    // page, an unmapped page, a page whose walk (under --walk-access-fault 0x50203000) ends in an
    // access fault, a writable page, and two addresses that are not canonical under Sv39. Every one
    // must take the misaligned cause and start no walk. The _recorded list first loads a doubleword
    // of each page, so the translation or the walk's fault is already held when the atomics come
    const uint64_t read_only = 0x5000'1000ull;
    const uint64_t unmapped = 0x5000'2000ull;
    const uint64_t walk_fault = 0x5020'3000ull;
    const uint64_t writable = 0x5000'3000ull;
    test.pages = {{read_only, PTE_R}, {walk_fault, PTE_R | PTE_W}, {writable, PTE_R | PTE_W}};
    if (name == "misaligned_atomic_recorded")
      for (uint64_t page : {read_only, unmapped, walk_fault, writable}) {
        test.ops.push_back(load_op(page + 0x100, 8));
        test.ops.push_back(fence_op());
      }
    const uint64_t targets[] = {walk_fault + 0x102, read_only + 0x101, unmapped + 0x102, 0x80'0000'0103ull,
                                0xffff'8000'0000'0102ull, writable + 0x103};
    for (AccessKind kind : {AccessKind::amo, AccessKind::sc, AccessKind::lr})
      for (uint64_t va : targets) {
        test.ops.push_back(atomic_op(kind, va, 4, kind == AccessKind::lr ? 0 : rng()));
        test.ops.push_back(fence_op());
      }
  } else if (name == "io") {
    // Uncached accesses to the I/O region, in program order
    uint64_t io = 0x40'0000'0000ull;
    test.ops.push_back(store_op(io, 8, 0x0123456789abcdefull));
    test.ops.push_back(load_op(io, 8));
    test.ops.push_back(store_op(io + 12, 2, 0xbeef));
    test.ops.push_back(load_op(io + 12, 2, true));
    test.ops.push_back(load_op(io + 8, 8));
    test.va_end = base + 64;
  } else if (!build_colour_test(name, options, rng, test)) {
    usage("unknown directed test " + name);
  }
  return test;
}

// Trace runs with aliases: every group of four pages from the symbol on is mapped onto the frame of
// its first page, one colour per page. QEMU ran the copies apart, so they must start out equal
void map_alias_groups(PageTableBuilder &builder, const Program &program, const Options &options) {
  constexpr uint64_t GROUP = 4 * MemoryImage::PAGE_BYTES;
  uint64_t first = program.symbol(options.alias_symbol);
  if (first % GROUP || builder.page_bytes() != MemoryImage::PAGE_BYTES)
    throw std::invalid_argument("--alias-groups needs 4k pages and a symbol aligned to 16 KiB");
  MemoryImage image = program.initial_image();
  for (unsigned group = 0; group < options.alias_groups; group++) {
    uint64_t frame = first + GROUP * group;
    for (uint64_t page = frame + MemoryImage::PAGE_BYTES; page < frame + GROUP; page += MemoryImage::PAGE_BYTES) {
      for (uint64_t offset = 0; offset < MemoryImage::PAGE_BYTES; offset++)
        if (image.byte(page + offset) != image.byte(frame + offset))
          throw std::invalid_argument("alias page " + hex(page) + " differs from " + hex(frame) + " in the image");
      builder.map_page(page, frame + builder.config().pa_offset, 0, PTE_R | PTE_W | PTE_X);
    }
  }
}

// Longest time from a store's commit to the next cycle with the store path empty. A store committed
// while an older one waits counts from the older one's commit
class StoreDrainMonitor {
 public:
  void clock(uint64_t cycle, const LsuInputs &in, const LsuOutputs &out) {
    if (in.commit_st_valid && out.commit_st_ready && pending_ == NONE) pending_ = cycle;
    if (!out.store_path_empty || pending_ == NONE || cycle <= pending_) return;
    uint64_t time = cycle - pending_;
    drains_++;
    total_ += time;
    if (time > longest_) {
      longest_ = time;
      longest_commit_ = pending_;
    }
    pending_ = NONE;
  }
  void restart() { pending_ = NONE; }
  uint64_t longest() const { return longest_; }
  uint64_t drains() const { return drains_; }
  std::string summary() const {
    char text[160];
    std::snprintf(text, sizeof text,
                  "store drains: %" PRIu64 ", longest %" PRIu64 " cycles (store committed in cycle %" PRIu64
                  "), mean %.1f",
                  drains_, longest_, longest_commit_, drains_ ? double(total_) / double(drains_) : 0.0);
    return text;
  }

 private:
  static constexpr uint64_t NONE = UINT64_MAX;
  uint64_t pending_ = NONE;
  uint64_t drains_ = 0;
  uint64_t total_ = 0;
  uint64_t longest_ = 0;
  uint64_t longest_commit_ = 0;
};

// Link messages of one line, with the responses of the ids that its requests used
class LineTracer {
 public:
  explicit LineTracer(int64_t line) : line_(line) {}

  void clock(uint64_t cycle, const LsuToL2 &link, const L2ToLsu &l2) {
    if (line_ < 0) return;
    if (link.req_valid && line_of(link.req_addr & PA_MASK) == uint64_t(line_)) {
      ids_.insert(link.req_id);
      std::printf("cycle %" PRIu64 " line %s: %s id %u colour %u\n", cycle, hex(uint64_t(line_) << LINE_SHIFT).c_str(),
                  req_name(link.req_op), link.req_id, link.req_colour);
    } else if (link.req_valid && link.req_op != REQ_GRANT_ACK) {
      ids_.erase(link.req_id);
    } else if (link.req_valid && ids_.count(link.req_id)) {
      std::printf("cycle %" PRIu64 " line %s: GrantAck id %u\n", cycle, hex(uint64_t(line_) << LINE_SHIFT).c_str(),
                  link.req_id);
    }
    if (l2.rsp_valid && ids_.count(l2.rsp_id))
      std::printf("cycle %" PRIu64 " line %s: %s id %u beat %u state %u\n", cycle,
                  hex(uint64_t(line_) << LINE_SHIFT).c_str(), rsp_name(l2.rsp_op), l2.rsp_id, unsigned(l2.rsp_beat),
                  l2.rsp_state);
    if (l2.snp_valid && l2.snp_line == uint64_t(line_)) {
      snoops_.insert(l2.snp_id);
      std::printf("cycle %" PRIu64 " line %s: %s id %u colour %u\n", cycle, hex(uint64_t(line_) << LINE_SHIFT).c_str(),
                  l2.snp_op == SNP_INVALID ? "SnpInvalid" : "SnpShared", l2.snp_id, l2.snp_colour);
    }
    if (link.dat_valid && link.dat_op != DAT_WB && snoops_.count(link.dat_id)) {
      std::printf("cycle %" PRIu64 " line %s: snoop response id %u state %u%s\n", cycle,
                  hex(uint64_t(line_) << LINE_SHIFT).c_str(), link.dat_id, link.dat_state,
                  link.dat_op == DAT_SNP_DATA ? " with data" : "");
      if (link.dat_op == DAT_SNP_ACK || link.dat_beat) snoops_.erase(link.dat_id);
    }
  }

 private:
  int64_t line_;
  std::set<uint8_t> ids_;
  std::set<uint8_t> snoops_;
};

// Mapping changes at a mid-run reset. Each moved page gets fresh contents in its new frame and the
// old frame keeps the old ones, so a load through a translation kept across the reset reads a
// wrong value
constexpr uint64_t REMAP_SHIFT = 0x4000'0000;

void change_mappings(PageTableBuilder &builder, PhysMemory &memory, const RefModel &ref, const DirectedTest &test,
                     bool remap, unsigned invalid_pages, std::mt19937_64 &rng) {
  uint64_t span = builder.page_bytes();
  std::vector<uint64_t> pages;
  for (uint64_t va = test.va_begin & ~(span - 1); va < test.va_end; va += span)
    if (builder.mapped(va)) pages.push_back(va);

  if (remap) {
    for (uint64_t va : pages) builder.move_page(va, REMAP_SHIFT);
    for (uint64_t va = test.va_begin & ~uint64_t{7}; va < test.va_end; va += 8) {
      Translation translation = ref.translate(va, false, false);
      if (translation.cause == CAUSE_NONE) memory.write(translation.pa, 8, rng());
    }
  }

  for (unsigned i = 0; i < invalid_pages && !pages.empty(); i++) {
    size_t pick = rng() % pages.size();
    builder.clear_bits(pages[pick], PTE_V);
    pages.erase(pages.begin() + long(pick));
  }
}

// Lines the second hart may take: read by the program and never written, or every line the
// program touches when it writes all it reads or when allowed. The agent leaves data unchanged
std::vector<uint64_t> agent_lines(const std::vector<MemAccess> &accesses, const RefModel &ref, bool written_too) {
  std::set<uint64_t> read;
  std::set<uint64_t> written;
  for (const MemAccess &access : accesses) {
    Translation translation = ref.translate(access.addr, false);
    if (translation.cause != CAUSE_NONE || translation.region != Pma::Kind::memory) continue;
    uint64_t first = line_of(translation.pa);
    uint64_t last = line_of(translation.pa + access.size - 1);
    for (uint64_t line = first; line <= last; line++) (access.writes() ? written : read).insert(line);
  }
  std::vector<uint64_t> lines;
  for (uint64_t line : read)
    if (!written.count(line)) lines.push_back(line);
  written_too = written_too || lines.empty();
  if (written_too)
    for (uint64_t line : read)
      if (written.count(line)) lines.push_back(line);
  if (written_too)
    for (uint64_t line : written)
      if (!read.count(line)) lines.push_back(line);
  return lines;
}

// Lines the writing agent may change: read by the program, those it also writes first, and never
// touched by an access that crosses a doubleword or by an atomic, because the core emulates or
// runs those without the checker
std::vector<uint64_t> writer_lines(const Program &program, const RefModel &ref, unsigned count, std::mt19937_64 &rng) {
  std::set<uint64_t> read, written, excluded;
  for (const TraceRecord &record : program.trace) {
    if (!record.is_memory()) continue;
    Translation translation = ref.translate(record.addr, false);
    if (translation.cause != CAUSE_NONE || translation.region != Pma::Kind::memory) continue;
    uint64_t line = line_of(translation.pa);
    bool odd = (record.addr % 8) + record.size > 8 || record.cls == InstClass::amo || record.cls == InstClass::lr ||
               record.cls == InstClass::sc;
    if (odd) excluded.insert(line);
    else if (record.cls == InstClass::load) read.insert(line);
    else written.insert(line);
  }
  std::vector<uint64_t> both, only_read;
  for (uint64_t line : read) {
    if (excluded.count(line)) continue;
    (written.count(line) ? both : only_read).push_back(line);
  }
  std::shuffle(both.begin(), both.end(), rng);
  std::shuffle(only_read.begin(), only_read.end(), rng);
  std::vector<uint64_t> lines;
  for (auto *list : {&both, &only_read})
    for (uint64_t line : *list)
      if (lines.size() < count) lines.push_back(line);
  return lines;
}

// Litmus tests: the program names litmus_x and litmus_y; the agent's side is a script repeated
// round after round
std::vector<AgentStep> litmus_script(const std::string &name, unsigned gap, uint64_t x_va, uint64_t x_pa, uint64_t y_pa,
                                     std::vector<std::pair<uint64_t, bool>> &doublewords) {
  constexpr uint64_t DATA = 0xda7a'0000'0000'0000ull;
  auto write = [gap](uint64_t pa, std::function<uint64_t(uint64_t)> value) {
    AgentStep step;
    step.line = line_of(pa);
    step.writes.push_back({pa, std::move(value)});
    step.gap = gap;
    return step;
  };
  auto read = [gap](uint64_t pa) {
    AgentStep step;
    step.line = line_of(pa);
    step.unique = false;
    step.reads.push_back(pa);
    step.gap = gap;
    return step;
  };
  auto data = [](uint64_t round) { return DATA | round; };
  auto flag = [](uint64_t round) { return round; };
  // A pointer to x with a version in its low six bits, which the program masks off
  auto pointer = [x_va](uint64_t round) { return x_va | (1 + round % 63); };

  if (name == "mp" || name == "mp_fence") {
    doublewords = {{x_pa, true}, {y_pa, true}};
    return {write(x_pa, data), write(y_pa, flag)};
  }
  if (name == "mp_ptr") {
    doublewords = {{x_pa, true}, {y_pa, true}};
    return {write(x_pa, data), write(y_pa, pointer)};
  }
  if (name == "corr") {
    doublewords = {{x_pa, true}};
    return {write(x_pa, data)};
  }
  if (name == "sb") {
    doublewords = {{x_pa, false}, {y_pa, true}};
    return {write(y_pa, data), read(x_pa)};
  }
  if (name == "lb") {
    doublewords = {{x_pa, true}, {y_pa, false}};
    return {read(y_pa), write(x_pa, data)};
  }
  usage("unknown litmus test " + name);
}

double figure(const std::string &name, double cycles, double loads, double fill_bw, double load_to_use, bool &known) {
  known = true;
  if (name == "lpc") return cycles ? loads / cycles : 0;
  if (name == "fill_bw") return fill_bw;
  if (name == "fill_bw_pct") return 100.0 * fill_bw / 32.0;
  if (name == "load_to_use") return load_to_use;
  known = false;
  return 0;
}

// Interrupts of an atomic at the ROB head and ownership requests for its line within a few cycles of
// each other, which is where a flush meets the head's ownership request
class HeadFlushMonitor {
 public:
  void interrupt(uint64_t cycle, uint64_t line) { note(interrupts_, requests_, cycle, line); }
  void request(uint64_t cycle, uint64_t line) { note(requests_, interrupts_, cycle, line); }
  uint64_t meetings() const { return meetings_; }

 private:
  using Events = std::deque<std::pair<uint64_t, uint64_t>>;
  static constexpr uint64_t WINDOW = 4;

  void note(Events &own, const Events &other, uint64_t cycle, uint64_t line) {
    for (const auto &event : other)
      if (event.second == line && event.first + WINDOW >= cycle) meetings_++;
    own.push_back({cycle, line});
    while (own.front().first + WINDOW < cycle) own.pop_front();
  }

  Events interrupts_;
  Events requests_;
  uint64_t meetings_ = 0;
};

// Counts of a trace run that show that a test reached its case
bool run_count(const std::string &name, const CoreStats &core, const RvwmoStats &agent, double &value) {
  if (name == "stores") value = double(core.committed_stores);
  else if (name == "atomics") value = double(core.committed_atomics);
  else if (name == "flushes")
    value = double(core.flushes_branch + core.flushes_lsu_request + core.flushes_wrong_prediction +
                   core.flushes_exception + core.flushes_interrupt);
  else if (name == "interrupts") value = double(core.flushes_interrupt);
  else if (name == "agent_writes") value = double(agent.agent_writes);
  else if (name == "sc_retries") value = double(core.sc_retries);
  else if (name == "atomics_one_tag") value = double(core.atomics_one_tag);
  else if (name == "atomics_one_tag_dispatched") value = double(core.atomics_one_tag_dispatched);
  else if (name == "atomics_two_tags") value = double(core.atomics_two_tags);
  else return false;
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  Options options = parse(argc, argv);
  FailureLog failures;
  std::mt19937_64 rng(options.seed);

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(int(options.seed & 0x7fffffff));
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1 << 30);
  auto dut = std::make_unique<Vgl_lsu>(context.get(), "top");

  Program program;
  bool traced = !options.elf.empty();
  DirectedTest directed;
  std::vector<MemAccess> accesses;
  try {
    if (traced) {
      program = load_program(options.elf, options.log);
      for (const TraceRecord &record : program.trace)
        if (record.is_memory()) accesses.push_back(access_of(record));
    } else {
      // Errors on every third GrantData unless the test list names others
      if (options.directed == "fill_error" && options.errors.empty())
        for (int nth = 0; nth < 6; nth++) {
          DirectedError error;
          error.op = RSP_GRANT_DATA;
          error.nth = nth * 3;
          options.errors.push_back(error);
        }
      if (options.directed == "ownership_error" && options.errors.empty()) {
        DirectedError error;
        error.op = RSP_GRANT_DATA;
        error.nth = 0;
        error.req_op = REQ_READ_UNIQUE;
        options.errors.push_back(error);
      }
      directed = build_directed(options, rng);
      for (const DirectedOp &op : directed.ops)
        if (op.kind == DirectedOp::Kind::access) accesses.push_back(op.access);
    }
  } catch (const std::exception &error) {
    std::printf("FAIL %s: setup: %s\n", options.name.c_str(), error.what());
    return 1;
  }
  if ((!directed.aliases.empty() || !directed.pages.empty()) && (options.satp == "bare" || options.page_level != 0))
    usage("directed test " + options.directed + " needs --satp sv39 or sv48 with 4k pages");

  // Memory, translation and the models
  Pma pma;
  L2Config l2_config;
  l2_config.latency = options.latency;
  l2_config.req_credits = options.req_credits;
  l2_config.wb_credits = options.wb_credits;
  l2_config.snp_data_credits = options.snp_data_credits;
  l2_config.rsp_credit_use = options.rsp_credit_use;
  l2_config.snp_credit_use = options.snp_credit_use;
  l2_config.delay_rate = options.delay_rate;
  l2_config.delay_max = options.delay_max;
  l2_config.beat_gap = options.beat_gap;
  l2_config.grant_exclusive = options.grant_exclusive;
  l2_config.grant_modified = options.grant_modified;
  l2_config.error_rate = options.error_rates;
  l2_config.ownership_errors = options.ownership_errors;
  l2_config.error_req_op = options.error_req_op;
  l2_config.directed_errors = options.errors;
  l2_config.wback_error_behind_own = options.wback_error_behind_own;
  l2_config.protocol_error_at = options.protocol_error_at;
  l2_config.wback_ack_delay = options.wback_ack_delay;
  l2_config.seed = options.seed * 7919 + 1;
  L2Model l2(l2_config, pma, failures);
  PhysMemory &memory = l2.memory();

  Privilege privilege;
  std::unique_ptr<PageTableBuilder> builder;
  if (options.satp != "bare") {
    PageMapConfig map_config;
    if (options.satp == "sv39") map_config.mode = SatpMode::sv39;
    else if (options.satp == "sv48") map_config.mode = SatpMode::sv48;
    else usage("satp mode is bare, sv39 or sv48");
    map_config.leaf_level = options.page_level;
    map_config.pa_offset = options.pa_offset;
    map_config.user = options.priv != "s" || options.sum >= 0;
    map_config.asid = uint16_t(options.asid);
    map_config.global = options.global_pages;
    try {
      builder = std::make_unique<PageTableBuilder>(memory, map_config);
      if (traced) {
        for (const Segment &segment : program.segments) builder->map_range(segment.vaddr, segment.vaddr + segment.memsz);
        if (options.alias_groups) map_alias_groups(*builder, program, options);
      } else {
        builder->map_range(directed.va_begin, directed.va_end, options.mxr >= 0 ? PTE_X : PTE_R | PTE_W | PTE_X);
        for (auto &alias : directed.aliases)
          builder->map_page(alias.first, alias.second + options.pa_offset, 0, PTE_R | PTE_W | PTE_X);
        for (auto &page : directed.pages) builder->map_page(page.first, page.first + options.pa_offset, 0, page.second);
      }
    } catch (const std::exception &error) {
      std::printf("FAIL %s: page tables: %s\n", options.name.c_str(), error.what());
      return 1;
    }
    privilege.satp = builder->satp();
    privilege.priv = options.priv == "s" ? 1 : 0;
    privilege.sum = options.sum == 1;
    privilege.mxr = options.mxr == 1;
  } else {
    privilege.priv = options.priv == "u" ? 0 : options.priv == "s" ? 1 : 3;
  }

  RefModel ref(pma, memory, memory);
  ref.set_privilege(privilege);
  try {
    if (traced) {
      load_segments(memory, program, ref);
    } else {
      // Random contents over the directed range, then the pointers of the chain test
      for (uint64_t va = directed.va_begin; va < directed.va_end; va += 8) {
        Translation translation = ref.translate(va, false);
        if (translation.cause == CAUSE_NONE) memory.write(translation.pa, 8, rng());
      }
      for (auto &pointer : directed.pointers) memory.write(ref.translate(pointer.first, false).pa, 8, pointer.second);
    }
  } catch (const std::exception &error) {
    std::printf("FAIL %s: memory image: %s\n", options.name.c_str(), error.what());
    return 1;
  }

  // A and D are cleared only now, because the image is loaded through the mapping. Every access
  // then faults until the core's handler sets them
  if (builder && (!options.accessed || !options.dirty)) {
    uint8_t bits = uint8_t((options.accessed ? 0 : PTE_A) | (options.dirty ? 0 : PTE_D));
    std::vector<std::pair<uint64_t, uint64_t>> ranges;
    if (traced)
      for (const Segment &segment : program.segments) ranges.push_back({segment.vaddr, segment.vaddr + segment.memsz});
    else
      ranges.push_back({directed.va_begin, directed.va_end});
    for (auto &alias : directed.aliases) ranges.push_back({alias.first, alias.first + builder->page_bytes()});
    for (auto &range : ranges)
      for (uint64_t va = range.first & ~(builder->page_bytes() - 1); va < range.second; va += builder->page_bytes())
        if (builder->mapped(va)) builder->clear_bits(va, bits);
  }

  // The entry above the leaves of each --walk-access-fault VA points outside every PMA region, so
  // every walk under it ends in an access fault
  if (builder)
    for (uint64_t va : options.walk_faults) {
      unsigned levels = builder->config().mode == SatpMode::sv48 ? 4 : 3;
      uint64_t vpn = (va >> PAGE_SHIFT) & ((uint64_t{1} << 36) - 1);
      const uint64_t ppn_mask = (uint64_t{1} << 44) - 1;
      uint64_t table = (privilege.satp & ppn_mask) << PAGE_SHIFT;
      for (unsigned level = levels - 1; level > options.page_level; level--) {
        uint64_t pte_pa = table + ((vpn >> (9 * level)) & 0x1ff) * 8;
        uint64_t pte = memory.read(pte_pa, 8);
        if (level == options.page_level + 1) {
          memory.write(pte_pa, 8, (pte & 0x3ff) | ((0x80'0000'0000ull >> PAGE_SHIFT) << 10));
          break;
        }
        table = ((pte >> 10) & ppn_mask) << PAGE_SHIFT;
      }
    }
  else if (!options.walk_faults.empty())
    usage("--walk-access-fault needs --satp");

  // Pages made invalid now fault at their first access; the core's handler maps them again
  if (builder && options.invalid_pages) {
    std::set<uint64_t> pages;
    for (const MemAccess &access : accesses) pages.insert(access.addr & ~(builder->page_bytes() - 1));
    std::vector<uint64_t> candidates(pages.begin(), pages.end());
    for (unsigned i = 0; i < options.invalid_pages && !candidates.empty(); i++) {
      size_t pick = rng() % candidates.size();
      builder->clear_bits(candidates[pick], PTE_V);
      candidates.erase(candidates.begin() + long(pick));
    }
  }
  PhysMemory initial = memory;
  ref.reset(initial);

  // Held request credit of a directed list
  if (options.credit_hold) {
    if (traced || !directed.credit_hold_va) usage("--credit-hold needs a directed test that names its line");
    Translation translation = ref.translate(directed.credit_hold_va, false, false);
    l2.hold_request_credit(line_of(translation.pa), options.credit_hold);
  }

  IoDevice device;
  l2.set_device(&device);

  auto symbol_pa = [&](const std::string &name) {
    Translation translation = ref.translate(program.symbol(name), false, false);
    if (translation.cause != CAUSE_NONE) throw std::invalid_argument("symbol " + name + " has no translation");
    return translation.pa;
  };
  // Every committed load of a trace run goes through the RVWMO checker, which also holds the
  // doublewords that the writing agent changes or reads
  RvwmoChecker checker;
  if (options.agent_write || !options.litmus.empty()) {
    std::vector<uint64_t> lines;
    std::vector<AgentStep> script;
    if (options.litmus.empty()) {
      lines = writer_lines(program, ref, options.agent_lines, rng);
      for (uint64_t line : lines)
        for (uint64_t pa = line << LINE_SHIFT; pa < (line + 1) << LINE_SHIFT; pa += 8)
          checker.add(pa, initial.read(pa, 8), true);
    } else {
      std::vector<std::pair<uint64_t, bool>> doublewords;
      uint64_t x_va = 0, y_va = 0;
      try {
        x_va = program.symbol("litmus_x");
        y_va = program.symbol("litmus_y");
      } catch (const std::exception &error) {
        std::printf("FAIL %s: litmus symbols: %s\n", options.name.c_str(), error.what());
        return 1;
      }
      script = litmus_script(options.litmus, options.litmus_gap, x_va, ref.translate(x_va, false).pa, ref.translate(y_va, false).pa,
                             doublewords);
      for (auto &doubleword : doublewords) checker.add(doubleword.first, initial.read(doubleword.first, 8), doubleword.second);
    }
    WriterAgentConfig writer_config;
    writer_config.period = options.agent_period;
    writer_config.seed = options.seed * 31 + 7;
    auto writer = std::make_unique<WriterAgent>(writer_config, checker, failures, lines);
    writer->set_script(std::move(script));
    l2.set_agent(std::move(writer));
  }
  try {
    if (options.agent && !options.agent_write && options.litmus.empty()) {
      SnoopAgentConfig agent_config;
      agent_config.period = options.agent_period;
      agent_config.hold_min = options.agent_hold_min;
      agent_config.hold_max = std::max(options.agent_hold_min, options.agent_hold_max);
      agent_config.seed = options.seed * 31 + 5;
      std::vector<uint64_t> lines;
      for (const std::string &name : options.agent_symbols) lines.push_back(line_of(symbol_pa(name)));
      if (options.agent_symbols.empty()) lines = agent_lines(accesses, ref, options.agent_written_lines);
      l2.set_agent(std::make_unique<SnoopAgent>(agent_config, lines));
    }
  } catch (const std::exception &error) {
    std::printf("FAIL %s: agent setup: %s\n", options.name.c_str(), error.what());
    return 1;
  }

  // Second hart of the hold ops: its writes reach the reference model as they reach memory
  DirectedWriter *directed_writer = nullptr;
  bool holds = false;
  for (const DirectedOp &op : directed.ops) holds |= op.kind == DirectedOp::Kind::hold;
  if (holds) {
    if (l2.agent()) usage("directed test " + options.directed + " has a second hart of its own");
    auto writer = std::make_unique<DirectedWriter>();
    directed_writer = writer.get();
    l2.set_agent(std::move(writer));
    l2.on_agent_write = [&ref](uint64_t pa, unsigned size, uint64_t value) { ref.write_physical(pa, size, value); };
  }

  // Rounds of the release agent: agent_flag_N (a word) and, if present, agent_data_N (a doubleword).
  // Memory starts with the old values and the agent writes the ones the program saw under QEMU
  ReleaseAgent *release = nullptr;
  if (options.release_agent) {
    std::vector<ReleaseRound> rounds;
    try {
      for (unsigned round_index = 0;; round_index++) {
        std::string flag = "agent_flag_" + std::to_string(round_index);
        if (!program.symbols.count(flag)) break;
        ReleaseRound round;
        round.flag_pa = symbol_pa(flag);
        round.flag_old = options.release_old;
        round.flag_new = memory.read(round.flag_pa, 4);
        std::string data = "agent_data_" + std::to_string(round_index);
        if (program.symbols.count(data)) {
          round.has_data = true;
          round.data_pa = symbol_pa(data);
          round.data_new = memory.read(round.data_pa, 8);
        }
        rounds.push_back(round);
      }
    } catch (const std::exception &error) {
      std::printf("FAIL %s: release agent setup: %s\n", options.name.c_str(), error.what());
      return 1;
    }
    if (rounds.empty()) usage("--release-agent needs agent_flag_0 in the program");
    ReleaseAgentConfig release_config;
    release_config.seed = options.seed * 37 + 9;
    auto agent = std::make_unique<ReleaseAgent>(release_config, rounds, failures);
    agent->preset(memory);
    release = agent.get();
    l2.set_agent(std::move(agent));
  }
  if (!options.ownership_error_symbol.empty()) {
    try {
      uint64_t first = line_of(symbol_pa(options.ownership_error_symbol));
      for (unsigned line = 0; line < options.ownership_error_lines; line++) l2.add_ownership_error_line(first + line);
    } catch (const std::exception &error) {
      std::printf("FAIL %s: ownership error lines: %s\n", options.name.c_str(), error.what());
      return 1;
    }
  }
  HoldOffMonitor holdoff(HoldOffConfig{}, failures);
  uint64_t io_starts = 0;

  TlbConfig tlb_config;
  tlb_config.latency_min = options.tlb_latency_min;
  tlb_config.latency_max = options.tlb_latency_max;
  tlb_config.ready_rate = options.tlb_ready_rate;
  tlb_config.answer_at_reset = options.tlb_answer_at_reset;
  tlb_config.seed = options.seed * 131 + 3;
  TlbModel tlb(tlb_config, memory, pma, failures);
  tlb.set_satp(privilege.satp);

  Scoreboard scoreboard(ref, l2, failures, traced ? &program : nullptr);
  scoreboard.set_page_tables(builder.get());
  scoreboard.set_agent_doublewords([&checker](uint64_t pa) { return checker.watched(pa); });
  scoreboard.set_fill_error_window(options.watchdog * 4);

  std::unique_ptr<Driver> driver;
  CoreModel *core_model = nullptr;
  std::unique_ptr<PageTableBuilder> second_table;
  uint64_t satp_switches = 0;
  uint64_t satp_switch_walks = 0;
  HeadFlushMonitor head_flushes;
  // Recent line fetches by L1 set ({colour, PA[11:6]}). A fill evicts a line of its set without a
  // sign on the link when that line is clean, and the eviction clears an LR reservation on it
  struct Fetch {
    uint64_t cycle;
    uint64_t line;
    unsigned set;
  };
  std::deque<Fetch> fetches;
  // ReadShared requests in the 3 cycles after a flush, whose allocation in LS4 met the flush or came
  // right after it
  uint64_t last_flush = UINT64_MAX;
  uint64_t flush_misses = 0;
  try {
    if (traced) {
#ifdef GL_HAVE_CORE_MODEL
      CoreConfig core_config;
      core_config.seed = options.seed;
      core_config.branch_flush_rate = options.flush_rate;
      core_config.decode_stall_rate = options.backpressure;
      core_config.dispatch_stall_rate = options.backpressure;
      core_config.load_issue_hold_rate = options.backpressure;
      core_config.store_address_hold_rate = options.backpressure;
      core_config.store_data_hold_rate = options.backpressure;
      core_config.commit_stall_rate = options.backpressure;
      core_config.watchdog_cycles = options.watchdog;
      core_config.interrupt_period = options.interrupt_sweep;
      core_config.early_load_rate = options.early_loads;
      core_config.alu_latency = options.alu_latency;
      core_config.decode_to_dispatch = options.dispatch_delay_min;
      core_config.decode_to_dispatch_max = options.dispatch_delay_max;
      core_config.issue_shuffle_rate = options.issue_shuffle;
      core_config.atomic_one_tag_rate = options.atomic_one_tag;
      core_config.satp = privilege.satp;
      core_config.priv = uint8_t(privilege.priv);
      core_config.sum = privilege.sum;
      core_config.mxr = privilege.mxr;
      for (unsigned op = unsigned(AmoOp::swap); op <= unsigned(AmoOp::maxu); op++)
        core_config.amo_codes[op] = AMO_OP_CODES[op];
      auto core = std::make_unique<CoreDriver>(program, core_config);
      core->core().accept_load = [&scoreboard](size_t index, const TraceRecord &record, uint64_t value) {
        return scoreboard.accept_load(index, record, value);
      };
      core->core().on_page_fault = [&scoreboard](uint64_t vaddr, bool store) { return scoreboard.page_fault(vaddr, store); };
      core->core().on_sfence = [&scoreboard](uint64_t vaddr) { scoreboard.sfence(vaddr); };
      core->core().watched_load = [&checker, &ref](const TraceRecord &record) {
        Translation translation = ref.translate(record.addr, false, false);
        return translation.cause == CAUSE_NONE && checker.watched(translation.pa);
      };
      core->core().on_commit = [&checker, &ref, &scoreboard, &l2](const CommitEvent &event) {
        uint64_t pa = 0;
        if (event.record->is_memory()) {
          Translation translation = ref.translate(event.record->addr, false, false);
          pa = translation.cause == CAUSE_NONE ? translation.pa : 0;
        }
        if (pa && event.record->cls == InstClass::store) {
          scoreboard.store_committed(line_of(pa), l2.cycle());
          scoreboard.store_committed(line_of(pa + event.record->size - 1), l2.cycle());
        }
        return checker.commit(event, pa);
      };
      core_model = &core->core();
      core->core().on_access_fault = [&scoreboard](const TraceRecord &record, unsigned cause, uint64_t tval) {
        return scoreboard.access_fault(record, cause, tval, 0);
      };
      CoreModel *core_model = &core->core();
      auto pa_of = [&ref](uint64_t va) { return ref.translate(va, false, false); };
      // Core cycles are converted to L2 cycles, which also count the power-on reset
      auto l2_cycle_of = [&l2, core_model](uint64_t core_cycle) {
        return l2.cycle() - std::min(l2.cycle(), core_model->cycle() - core_cycle);
      };
      core->core().is_io = [pa_of](uint64_t va) {
        Translation translation = pa_of(va);
        return translation.cause == CAUSE_NONE && translation.region == Pma::Kind::io;
      };
      core->core().expected_fault = [&scoreboard](size_t index, const TraceRecord &record, unsigned cause, uint64_t tval) {
        return scoreboard.expected_fault(index, record, cause, tval);
      };
      core->core().older_value = [release, pa_of, l2_cycle_of, &l2](size_t, const TraceRecord &record, uint64_t value,
                                                                    uint64_t since) {
        if (!release || record.cls == InstClass::sc) return false;
        uint64_t raw = extend(value, record.size, false);
        // A retried AMO writes again, so only one that leaves memory as it was may run twice
        if (record.cls == InstClass::amo &&
            extend(amo_result(record.amo, record.size, raw, record.store_data), record.size, false) != raw)
          return false;
        return release->older_value(pa_of(record.addr).pa, record.size, raw, l2_cycle_of(since), l2.cycle());
      };
      core->core().reservation_lost = [pa_of, l2_cycle_of, &l2, &failures, &fetches](const TraceRecord &record,
                                                                                    uint64_t since) {
        uint64_t pa = pa_of(record.addr).pa;
        uint64_t line = line_of(pa);
        unsigned set = unsigned(((record.addr >> 12) & 3) << 6 | ((pa >> LINE_SHIFT) & 63));
        uint64_t from = l2_cycle_of(since);
        from -= std::min<uint64_t>(from, 128);
        for (const LineEvent &event : l2.line_events())
          if (event.line == line && event.answered >= from) return true;
        for (const Fetch &fetch : fetches)
          if (fetch.set == set && fetch.line != line && fetch.cycle >= from) return true;
        failures.fail(l2.cycle(), "core", "SC at pc " + hex(record.pc) +
                                              " failed with no snoop or write-back of its line and no fill in its set"
                                              " since its LR");
        return false;
      };
      core->core().on_head_started = [&, pa_of](size_t index, const TraceRecord &record) {
        uint64_t line = line_of(pa_of(record.addr).pa);
        if (record.cls == InstClass::load) io_starts++;
        if (record.cls == InstClass::lr)
          holdoff.lr_started(line, unsigned(((record.addr >> 12) & 3) << 6 | (line & 63)), l2.cycle());
        if (record.cls == InstClass::sc) holdoff.sc_started(line, l2.cycle());
        if (record.cls != InstClass::load) scoreboard.check_store_path(index, "atomic at pc " + hex(record.pc) + " started");

        // An AMO or LR starts only once it owns its line
        LineState state = l2.l1_state(line);
        if ((record.cls == InstClass::amo || record.cls == InstClass::lr) && state != LineState::E &&
            state != LineState::M)
          failures.fail(l2.cycle(), "core", "atomic at pc " + hex(record.pc) + " started while the L2 lists its line as " +
                                                state_name(state));
      };
      core->core().on_head_interrupt = [&head_flushes, &l2, &scoreboard, pa_of](const TraceRecord &record) {
        head_flushes.interrupt(l2.cycle(), line_of(pa_of(record.addr).pa));
        if (record.cls != InstClass::load) scoreboard.atomic_flushed(line_of(pa_of(record.addr).pa), l2.cycle());
      };
      core->core().on_fence = [&scoreboard](size_t index) {
        scoreboard.check_store_path(index, "FENCE at trace record " + std::to_string(index) + " committed");
      };
      driver = std::move(core);
#else
      throw std::runtime_error("trace runs need the core model, which this build lacks");
#endif
    } else {
      DirectedConfig directed_config;
      directed_config.window = options.window;
      directed_config.flush_rate = options.flush_rate;
      directed_config.hold_rate = options.backpressure;
      directed_config.early_rate = options.early_loads;
      directed_config.watchdog = options.watchdog;
      directed_config.seed = options.seed;
      directed_config.privilege = privilege;
      directed_config.verbose = options.verbose;
      auto directed_core = std::make_unique<DirectedCore>(directed.ops, directed_config, scoreboard, failures);
      if (directed_writer)
        directed_core->on_hold = [&ref, &l2, &options, directed_writer, started = uint64_t{0}](
                                     const DirectedOp &op) mutable {
          if (!started) {
            started = l2.cycle();
            directed_writer->write(ref.translate(op.access.addr, true, false).pa, op.access.data);
            return false;
          }
          if (directed_writer->idle()) {
            started = 0;
            return true;
          }
          if (l2.cycle() > started + options.watchdog)
            throw std::runtime_error("the second hart's write of " + hex(op.access.addr) + " waited " +
                                     std::to_string(options.watchdog) + " cycles for its line");
          return false;
        };
      // Pages covered by an SFENCE.VMA move to frames 1 GiB higher with fresh contents, so that a
      // translation the fence should have removed reads a wrong value
      if (builder)
        directed_core->on_sfence = [&builder, &memory, &ref, &rng](const DirectedOp &op) {
          uint64_t span = builder->page_bytes();
          std::vector<uint64_t> pages;
          if (op.sfence_rs1) pages.push_back(op.sfence_vaddr & ~(span - 1));
          else
            for (uint64_t va = DIRECTED_BASE; va < DIRECTED_BASE + 8 * 0x1000; va += span) pages.push_back(va);
          for (uint64_t page : pages) {
            builder->move_page(page, REMAP_SHIFT);
            for (uint64_t va = page; va < page + span; va += 8) {
              uint64_t pa = ref.translate(va, false, false).pa;
              uint64_t value = rng();
              memory.write(pa, 8, value);
              ref.write_physical(pa, 8, value);
            }
          }
          uint64_t tables = builder->config().table_base;
          for (uint64_t pa = tables; pa < tables + builder->table_pages(); pa += 8)
            ref.write_physical(pa, 8, memory.read(pa, 8));
        };
      // A second table for satp_switch, on frames 1 GiB higher with their own contents and under the
      // same ASID, so that only the invalidation on a satp change keeps the old translations out
      if (builder && options.directed == "satp_switch") {
        PageMapConfig map_config = builder->config();
        map_config.pa_offset += 0x4000'0000;
        map_config.table_base += 0x1'0000'0000ull;
        second_table = std::make_unique<PageTableBuilder>(memory, map_config);
        second_table->map_range(directed.va_begin, directed.va_end);
        for (uint64_t pa = map_config.table_base; pa < map_config.table_base + second_table->table_pages(); pa += 8)
          ref.write_physical(pa, 8, memory.read(pa, 8));
        RefModel other(pma, memory, memory);
        Privilege second = privilege;
        second.satp = second_table->satp();
        other.set_privilege(second);
        for (uint64_t va = directed.va_begin; va < directed.va_end; va += 8) {
          uint64_t pa = other.translate(va, false, false).pa;
          uint64_t value = rng();
          memory.write(pa, 8, value);
          ref.write_physical(pa, 8, value);
        }
        directed_core->on_satp_switch = [&]() {
          Privilege next = ref.privilege();
          next.satp = next.satp == privilege.satp ? second_table->satp() : privilege.satp;
          ref.set_privilege(next);
          satp_switches++;
          if (!tlb.idle()) satp_switch_walks++;
          return next.satp;
        };
      }
      driver = std::move(directed_core);
    }
  } catch (const std::exception &error) {
    std::printf("FAIL %s: driver setup: %s\n", options.name.c_str(), error.what());
    return 1;
  }

  // Predictor model, on trace runs, where the core looks up and uses predictions
  std::unique_ptr<VpModel> vp;
  MemoryImage program_image;
  std::pair<uint64_t, uint64_t> vp_range{0, 0};
  if (!options.vp_range_from.empty()) {
    try {
      vp_range = {program.symbol(options.vp_range_from), program.symbol(options.vp_range_to)};
    } catch (const std::exception &error) {
      std::printf("FAIL %s: --vp-range: %s\n", options.name.c_str(), error.what());
      return 1;
    }
  }
  if (traced) {
    program_image = program.initial_image();
    vp = std::make_unique<VpModel>(failures);
    vp->backing = [&ref, &memory, &program_image](uint64_t va) -> std::optional<uint8_t> {
      Translation translation = ref.translate(va, false, false);
      if (translation.cause == CAUSE_NONE && translation.region == Pma::Kind::memory) return memory.byte(translation.pa);
      if (program_image.contains(va, 1)) return program_image.byte(va);
      return std::nullopt;
    };
    vp->translate = [&ref](uint64_t va) -> std::optional<uint64_t> {
      Translation translation = ref.translate(va, false, false);
      if (translation.cause != CAUSE_NONE) return std::nullopt;
      return translation.pa;
    };
    vp->physical = [&memory](uint64_t pa) { return memory.byte(pa); };
    l2.on_agent_write = [&vp](uint64_t pa, unsigned size, uint64_t value) { vp->external_write(pa, size, value); };
  }

  // Address-space switches. Once the marker load has committed and no access is in flight, satp
  // moves to a second table that maps every segment to other physical pages, or the privilege
  // moves to M, where PA = VA. The committed contents are copied to the new pages first, so the
  // trace stays right, while a value-table entry of the old pages would now be stale
  struct Switch {
    uint64_t pc;
    bool satp;
  };
  std::deque<Switch> switches;
  std::unique_ptr<PageTableBuilder> second_space;
  Privilege current = privilege;
  bool switched = false;
  if (!options.switches.empty()) {
    if (!traced || !builder || options.reset_at || options.invalid_pages)
      usage("--switch needs a trace run with --satp, and no --reset-at or --invalid-pages");
    try {
      for (const auto &entry : options.switches) switches.push_back({program.symbol(entry.first), entry.second == "satp"});
      PageMapConfig map_config = builder->config();
      map_config.pa_offset += 0x4000'0000;
      map_config.asid++;
      map_config.table_base += 0x1'0000'0000ull;
      second_space = std::make_unique<PageTableBuilder>(memory, map_config);
      for (const Segment &segment : program.segments) second_space->map_range(segment.vaddr, segment.vaddr + segment.memsz);
      for (uint64_t pa = map_config.table_base; pa < map_config.table_base + second_space->table_pages(); pa += 8)
        ref.write_physical(pa, 8, memory.read(pa, 8));
    } catch (const std::exception &error) {
      std::printf("FAIL %s: switch setup: %s\n", options.name.c_str(), error.what());
      return 1;
    }
  }
  auto switch_space = [&](bool satp) {
    Privilege next = current;
    if (satp) next.satp = second_space->satp();
    else next.priv = 3;
    RefModel target(pma, memory, memory);
    target.set_privilege(next);
    for (const Segment &segment : program.segments)
      for (uint64_t va = segment.vaddr & ~uint64_t{7}; va < segment.vaddr + segment.memsz; va += 8) {
        uint64_t from = ref.translate(va, false, false).pa;
        uint64_t to = target.translate(va, false, false).pa;
        uint64_t value = ref.memory().read(from, 8);
        ref.write_physical(to, 8, value);
        memory.write(to, 8, value);
      }
    current = next;
    ref.set_privilege(current);
    switched = true;
  };

  // Cycle loop
  enum class Phase { run, drain, flush, registers, done };
  Phase phase = Phase::run;
  uint64_t cycle = 0;
  uint64_t reset_until = 8;  // power-on reset
  uint64_t reset_begin = 0;
  uint64_t last_reset_end = 0;
  bool mid_reset_done = options.reset_at == 0;
  uint64_t run_start = 0;
  uint64_t run_end = 0;
  uint64_t phase_start = 0;
  uint64_t quiet_since = 0;
  uint64_t prefetches_idle_from = UINT64_MAX;
  bool prefetch_check_busy = false;
  uint64_t prefetch_counts[2] = {};
  int64_t prefetches_in_flight = -1;
  uint64_t first_ready_cycle = 0;
  uint64_t window_begin = 0;
  uint64_t window_end = 0;
  uint64_t window_stores_begin = 0;
  uint64_t window_stores_end = 0;
  int errors_seen = 0;
  uint64_t protocol_assertions = 0;
  std::string abort_reason;
  ChainObserver chain;
  QueueOccupancy occupancy;
  StoreDrainMonitor drains;
  LineTracer line_tracer(options.trace_line);

  // Register port. Every read is checked against what the register block must hold: CTRL as last
  // written, BUILD, and counters that never fall unless written or reset
  RegisterPort port(failures);
  std::map<uint16_t, uint64_t> values;
  uint64_t ctrl = CTRL_RESET;
  uint64_t ctrl_queued = CTRL_RESET;
  uint64_t ctrl_before_reset = CTRL_RESET;
  uint64_t floors[COUNTERS] = {};
  // A run without --build-bits is on a harness of the full build
  const uint64_t build_options = options.build_bits >= 0 ? uint64_t(options.build_bits) : CTRL_RESET;
  uint64_t accepted_at_reset = 0;
  bool holding = false;
  uint64_t background = 0;
  size_t next_ctrl_write = 0;

  // Run-time enables: predictions stop, the prefetch counter stops, and violations are kept apart
  // for the time with and without store sets, once a CTRL write has settled
  constexpr uint64_t CTRL_SETTLE = 8;
  constexpr uint64_t MDP_SETTLE = 256;
  uint64_t pred_quiet_from = UINT64_MAX;
  std::deque<uint64_t> prefetch_reads;
  bool prefetch_frozen = false;
  uint64_t prefetches_frozen = 0;
  uint64_t mdp_changed = 0;
  uint64_t violations_seen = 0;
  uint64_t mdp_on_violations = 0;
  uint64_t mdp_off_violations = 0;
  uint64_t loads_seen = 0;
  uint64_t mdp_off_loads = 0;

  PortMonitor ports;
  // Monitor counts at the end of each recent cycle. A counter read in the run must lie between the
  // events of every cycle before the read and those that end READ_LAG cycles earlier, because the
  // counters take their events from a register
  constexpr uint64_t READ_LAG = 2;
  std::deque<std::pair<uint64_t, PortCounts>> port_history;
  uint64_t counter_reads_checked = 0;
  CounterTrace counter_trace;
  size_t next_counter_write = 0;
  unsigned next_counter_read = 0;
  uint64_t exact_reads_checked = 0;
  uint64_t counter_reads_after_reset = 0;
  CommittedCounts at_reset;
  auto committed_now = [&]() {
    CommittedCounts now;
    now.loads = driver->loads_committed();
    now.stores = driver->stores_committed();
    if (vp) {
      now.used = vp->stats().used;
      now.wrong = vp->stats().used - vp->stats().correct;
    }
    return now;
  };

  auto check_read = [&](uint16_t addr, uint64_t taken, uint64_t value) {
    bool before_reset = taken < reset_begin;
    if (addr == REG_CTRL) {
      uint64_t expected = before_reset ? ctrl_before_reset : ctrl;
      if (value != expected)
        failures.fail(cycle, "registers", "CTRL reads " + hex(value) + ", expected " + hex(expected));
    } else if (addr == REG_BUILD && options.build_bits >= 0 && value != uint64_t(options.build_bits)) {
      failures.fail(cycle, "registers", "BUILD reads " + hex(value) + ", expected " + hex(uint64_t(options.build_bits)));
    } else if (addr >= REG_COUNTERS && addr < counter_addr(COUNTERS) && !before_reset) {
      unsigned counter = (addr - REG_COUNTERS) / 8;
      bool exact = options.counter_reads && CounterTrace::traced(counter);
      if (value < floors[counter] && !exact)
        failures.fail(cycle, "registers", std::string(counter_name(counter)) + " counter fell from " +
                                              std::to_string(floors[counter]) + " to " + std::to_string(value));
      floors[counter] = value;

      auto count_at = [&](uint64_t when, uint64_t &count) {
        for (const auto &snapshot : port_history)
          if (snapshot.first == when) return port_event_count(counter, snapshot.second, count);
        return false;
      };
      uint64_t newest = 0;
      uint64_t oldest = 0;
      // With --counter-reads the exact check below takes its place, and counters may have been written
      if (!options.counter_reads && !holding && taken > READ_LAG + 1 && count_at(taken - 1, newest) &&
          count_at(taken - 1 - READ_LAG, oldest)) {
        counter_reads_checked++;
        if (value > newest || value < oldest)
          failures.fail(cycle, "registers", std::string(counter_name(counter)) + " counter reads " +
                                                std::to_string(value) + " in cycle " + std::to_string(taken) +
                                                ", expected " + std::to_string(oldest) + " to " +
                                                std::to_string(newest) + " from the port events");
      }
    }
    if (options.counter_reads && addr >= REG_COUNTERS && addr < counter_addr(COUNTERS) &&
        CounterTrace::traced(unsigned(addr - REG_COUNTERS) / 8)) {
      unsigned counter = (addr - REG_COUNTERS) / 8;
      uint64_t expected = counter_trace.expected(counter, taken);
      exact_reads_checked++;
      if (reset_begin > 0 && taken >= last_reset_end && taken <= last_reset_end + 2) counter_reads_after_reset++;
      if (value != expected)
        failures.fail(cycle, "counters", std::string(counter_name(counter)) + " counter read in cycle " +
                                             std::to_string(taken) + " returns " + std::to_string(value) +
                                             ", expected " + std::to_string(expected) + " from the port events");
    }
    values[addr] = value;
  };
  auto read = [&](uint16_t addr, std::function<void(uint64_t)> then = nullptr) {
    port.read(addr, [&check_read, addr, then](uint64_t taken, uint64_t value) {
      check_read(addr, taken, value);
      if (then) then(value);
    });
  };
  auto expect = [&](uint16_t addr, uint64_t expected, const std::string &when) {
    read(addr, [&failures, &cycle, addr, expected, when](uint64_t value) {
      if (value != expected)
        failures.fail(cycle, "registers", "register " + hex(addr) + " reads " + hex(value) + " " + when + ", expected " +
                                              hex(expected));
    });
  };

  auto set_ctrl = [&](uint64_t taken, uint64_t value) {
    value &= CTRL_RESET;
    uint64_t old = ctrl;
    ctrl = value;
    if (value & CTRL_VP) pred_quiet_from = UINT64_MAX;
    else if (pred_quiet_from == UINT64_MAX) pred_quiet_from = taken + CTRL_SETTLE;
    if ((old & CTRL_VPF) && !(value & CTRL_VPF)) prefetch_reads.push_back(taken + CTRL_SETTLE);
    if ((old ^ value) & CTRL_MDP) mdp_changed = taken;
    std::printf("cycle %" PRIu64 ": CTRL %s -> %s\n", taken, hex(old).c_str(), hex(value).c_str());
  };
  auto write = [&](uint16_t addr, uint64_t value, std::function<void()> then = nullptr) {
    if (addr == REG_CTRL) ctrl_queued = value & CTRL_RESET;
    port.write(addr, value, [&set_ctrl, &floors, build_options, addr, then](uint64_t taken, uint64_t data) {
      if (addr == REG_CTRL) set_ctrl(taken, data);
      if (addr >= REG_COUNTERS && addr < counter_addr(COUNTERS) &&
          counter_built(unsigned(addr - REG_COUNTERS) / 8, build_options))
        floors[(addr - REG_COUNTERS) / 8] = data;
      if (then) then();
    });
  };
  // The prefetch counter must not move from a settled disable until the enable
  auto write_ctrl = [&](uint64_t value) {
    if (!(ctrl_queued & CTRL_VPF) && (value & CTRL_VPF))
      read(counter_addr(CNT_PF_ISSUED), [&](uint64_t issued) {
        if (prefetch_frozen && issued != prefetches_frozen)
          failures.fail(cycle, "registers", "prefetches issued went from " + std::to_string(prefetches_frozen) + " to " +
                                                std::to_string(issued) + " while the prefetch engine was disabled");
        prefetch_frozen = false;
      });
    write(REG_CTRL, value);
  };

  // With --reg-traffic the core waits after every reset until the port has been checked. After
  // power-on the first access is a read of CTRL, after a mid-run reset it is a CTRL write that was
  // offered throughout the reset
  auto check_sequence = [&](bool power_on) {
    holding = true;
    if (power_on) {
      read(REG_CTRL);
    } else {
      write(REG_CTRL, 0);
      read(REG_CTRL);
    }
    std::string when = power_on ? "after power-on" : "after a reset";
    for (uint16_t addr : {REG_ERR_STATUS, REG_ERR_ADDR, REG_ERR_INFO}) expect(addr, 0, when);
    read(REG_BUILD);
    for (unsigned counter = 0; counter < COUNTERS; counter++) expect(counter_addr(counter), 0, when);
    if (power_on) {
      for (unsigned counter = 0; counter < COUNTERS; counter++) {
        uint64_t pattern = 0x0123'4567'0000'00a5ull | (uint64_t{counter} << 8);
        write(counter_addr(counter), pattern);
        expect(counter_addr(counter), counter_built(counter, build_options) ? pattern : 0, "after a write");
        write(counter_addr(counter), 0);
        expect(counter_addr(counter), 0, "after a write");
      }
    }
    write(REG_CTRL, CTRL_RESET);
    read(REG_CTRL, [&holding](uint64_t) { holding = false; });
  };
  // Background traffic in the run: reads of every register and writes of zero to ERR_STATUS, which
  // clear nothing
  auto next_background = [&]() {
    static const uint16_t fixed[] = {REG_CTRL, REG_BUILD, REG_ERR_STATUS};
    uint64_t step = background++ % (COUNTERS + 4);
    if (step < 3) read(fixed[step]);
    else if (step == 3) write(REG_ERR_STATUS, 0);
    else read(counter_addr(unsigned(step - 4)));
  };

  if (options.reg_traffic) check_sequence(true);
  else read(REG_CTRL);

  // Writes to read-only and unlisted addresses change nothing, unlisted addresses read 0 and CTRL keeps
  // its three bits. Zero goes to the addresses that a short decode would take for CTRL, and ones to
  // the others
  if (options.reg_probe) {
    holding = true;
    const uint64_t ones = ~uint64_t{0};
    const uint16_t unlisted[] = {0x028, 0x030, 0x0f8, 0x178, 0x180, 0x1f8, 0x300, 0x500, 0x900, 0xff8};
    const uint16_t ctrl_aliases[] = {0x200, 0x400, 0x800, 0xc00};
    for (uint16_t addr : {REG_ERR_STATUS, REG_ERR_ADDR, REG_ERR_INFO, REG_BUILD}) write(addr, ones);
    for (uint16_t addr : unlisted) write(addr, ones);
    for (uint16_t addr : ctrl_aliases) write(addr, 0);
    uint64_t build = options.build_bits >= 0 ? uint64_t(options.build_bits) : CTRL_RESET;
    std::string when = "after writes to read-only and unlisted addresses";
    expect(REG_CTRL, CTRL_RESET, when);
    for (uint16_t addr : {REG_ERR_STATUS, REG_ERR_ADDR, REG_ERR_INFO}) expect(addr, 0, when);
    expect(REG_BUILD, build, when);
    for (uint16_t addr : unlisted) expect(addr, 0, when);
    for (uint16_t addr : ctrl_aliases) expect(addr, 0, when);
    for (unsigned counter = 0; counter < COUNTERS; counter++) expect(counter_addr(counter), 0, when);
    write(REG_CTRL, ones & ~CTRL_RESET);
    expect(REG_CTRL, 0, "after a write of ones to the unlisted bits only");
    write(REG_CTRL, ones);
    read(REG_CTRL, [&holding](uint64_t) { holding = false; });
  }

  // Predictor counters at power-on: each written with a pattern and read in the next cycle, which
  // returns the pattern, or 0 for a counter of a feature that the build lacks. Zero is written back,
  // so the counters start the run from 0 as after reset
  std::array<uint64_t, COUNTERS> probe_written{};
  if (options.counter_probe) {
    holding = true;
    const uint64_t pattern = 0x1234'5678'90ab'cdefull;
    uint64_t build = options.build_bits >= 0 ? uint64_t(options.build_bits) : CTRL_RESET;
    for (unsigned counter : {CNT_PRED_MADE, CNT_PRED_USED, CNT_PRED_WRONG, CNT_VT_HITS, CNT_PF_ISSUED, CNT_PF_DROPPED,
                             CNT_PF_FILLED}) {
      bool predictor = counter <= CNT_VT_HITS;
      bool present = (build & (predictor ? CTRL_VP : CTRL_VPF)) != 0;
      uint64_t expected = present ? pattern : 0;
      std::string rule = present ? "the written value" : predictor ? "no value predictor in the build"
                                                                   : "no prefetch engine in the build";
      port.write(counter_addr(counter), pattern,
                 [&probe_written, counter](uint64_t taken, uint64_t) { probe_written[counter] = taken; });
      port.read(counter_addr(counter), [&, counter, expected, rule](uint64_t taken, uint64_t value) {
        std::string what = std::string(counter_name(counter)) + " counter read in cycle " + std::to_string(taken);
        if (taken != probe_written[counter] + 1)
          failures.fail(cycle, "counters", what + " was not taken in the cycle after its write");
        else if (value != expected)
          failures.fail(cycle, "counters", what + ", the cycle after a write of " + hex(pattern) + ", returns " +
                                               hex(value) + ", expected " + hex(expected) + " (" + rule + ")");
      });
      port.write(counter_addr(counter), 0);
    }
    read(REG_CTRL, [&holding](uint64_t) { holding = false; });
  }

  // Error log polling: ERR_STATUS is read whenever the port is free, and a logged error is read out
  // and cleared, so that every error of the run is checked, not only the first. The follow-up accesses
  // are queued in the next cycle, because an access queued while the port samples would count as
  // taken without having been driven
  ErrorLogWatch error_log;
  bool error_poll_busy = false;
  bool error_follow_up = false;
  bool error_held = false;
  uint64_t error_status = 0;
  bool irq_at[8] = {};

  // With --err-other-writes a logged error is held through writes with bit 0 set to registers that
  // such a write leaves alone, and it must read the same afterwards. CTRL gets the value it holds, so
  // the run goes on as without them
  const uint16_t hold_unlisted[] = {0x028, 0x0f8, 0x178, 0x208, 0x408, 0x808, 0xff8};
  uint64_t logged_addr = 0;
  uint64_t logged_info = 0;
  uint64_t holds_started = 0;
  uint64_t error_holds = 0;
  auto hold_error = [&]() {
    const uint64_t ones = ~uint64_t{0};
    uint16_t unlisted = hold_unlisted[holds_started++ % (sizeof hold_unlisted / sizeof hold_unlisted[0])];
    write(REG_CTRL, ctrl_queued);
    for (uint16_t addr : {uint16_t(REG_ERR_ADDR), uint16_t(REG_ERR_INFO), uint16_t(REG_BUILD), unlisted})
      write(addr, ones);
    std::string after = " after writes to CTRL, ERR_ADDR, ERR_INFO, BUILD and " + hex(unlisted);
    read(REG_ERR_STATUS, [&, after](uint64_t value) {
      if (!(value & 1)) failures.fail(cycle, "error log", "ERR_STATUS.VALID cleared" + after);
    });
    read(REG_ERR_ADDR, [&, after](uint64_t value) {
      if (value != logged_addr)
        failures.fail(cycle, "error log", "ERR_ADDR went from " + hex(logged_addr) + " to " + hex(value) + after);
    });
    read(REG_ERR_INFO, [&, after](uint64_t value) {
      if (value != logged_info)
        failures.fail(cycle, "error log", "ERR_INFO went from " + hex(logged_info) + " to " + hex(value) + after);
      error_holds++;
    });
  };

  auto poll_error_log = [&]() {
    if (error_follow_up) {
      error_follow_up = false;
      if (error_status & 1) {
        read(REG_ERR_ADDR, [&](uint64_t value) {
          error_log.address(value);
          logged_addr = value;
        });
        read(REG_ERR_INFO, [&](uint64_t value) {
          error_log.info(value);
          logged_info = value;
        });
        if (options.err_other_writes) hold_error();
      }
      port.write(REG_ERR_STATUS, error_status & 3, [&](uint64_t written, uint64_t bits) {
        error_log.cleared(written, bits);
        error_poll_busy = false;
        error_held = false;
      });
      return;
    }
    error_poll_busy = true;
    port.read(REG_ERR_STATUS, [&](uint64_t taken, uint64_t status) {
      check_read(REG_ERR_STATUS, taken, status);
      error_log.status(taken, status, irq_at[taken % 8], failures);
      error_status = status;
      error_held = (status & 1) != 0;
      error_follow_up = (status & 3) != 0;
      if (!error_follow_up) error_poll_busy = false;
    });
  };

  // With --reg-junk every cycle that carries no write drives random write data, and every cycle with
  // i_reg_valid low also drives a random address and write bit. Half of those addresses name a listed
  // register, so that an idle cycle looks like a write to it
  std::vector<uint16_t> listed_addrs = {REG_CTRL, REG_ERR_STATUS, REG_ERR_ADDR, REG_ERR_INFO, REG_BUILD};
  for (unsigned counter = 0; counter < COUNTERS; counter++) listed_addrs.push_back(counter_addr(counter));
  uint64_t junk_writes = 0;
  uint64_t junk_while_held = 0;

  dut->i_clk = 1;
  dut->i_rst_n = 0;
  dut->eval();
  l2.set_reset(true);
  tlb.set_reset(true);

  LsuOutputs now{};
  LsuOutputs settled{};
  while (phase != Phase::done) {
    bool in_reset = cycle < reset_until;

    // Mid-run reset: the LSU loses its lines, so the program starts over on a fresh memory image
    bool reset_due = cycle >= options.reset_at && (!options.reset_on_walk || !tlb.idle());
    if (!mid_reset_done && phase == Phase::run && reset_due) {
      mid_reset_done = true;
      reset_begin = cycle;
      reset_until = cycle + options.reset_cycles;
      in_reset = true;
      l2.set_reset(true);
      tlb.set_reset(true);
      memory = initial;
      if (builder && (options.reset_remap || options.reset_invalid_pages))
        change_mappings(*builder, memory, ref, directed, options.reset_remap, options.reset_invalid_pages, rng);
      ref.reset(memory);
      device.reset();
      io_starts = 0;
      scoreboard.restart();
      at_reset = committed_now();
      driver->reset();
      if (vp) vp->reset();
      ports.restart();
      occupancy.restart();
      drains.restart();
      port_history.clear();
      port.clear();
      ctrl_before_reset = ctrl;
      ctrl = ctrl_queued = CTRL_RESET;
      std::fill(std::begin(floors), std::end(floors), 0);
      pred_quiet_from = UINT64_MAX;
      prefetch_reads.clear();
      prefetch_frozen = false;
      mdp_changed = 0;
      counter_trace.reset(cycle);
      if (options.reg_traffic) check_sequence(false);
      else read(REG_CTRL);
      if (options.counter_reads)
        for (unsigned round = 0; round < 2; round++)
          for (unsigned counter : CounterTrace::TRACED) read(counter_addr(counter));
      first_ready_cycle = 0;
      std::printf("reset at cycle %" PRIu64 " for %u cycles\n", cycle, options.reset_cycles);
    }
    if (!in_reset && cycle == reset_until) {
      l2.set_reset(false);
      tlb.set_reset(false);
      last_reset_end = cycle;
      if (options.err_poll) error_log.start(cycle);
      accepted_at_reset = port.accepted();
      if (vp) vp->reset_end(cycle);
      if (run_start == 0) run_start = cycle;
    }
    bool core_running = !in_reset && !holding;

    // Register traffic of the run, scheduled CTRL writes and the reads that follow a disable
    if (!in_reset && phase == Phase::run && !holding) {
      if (options.reg_traffic && port.queued() == 0) next_background();
      while (next_ctrl_write < options.ctrl_writes.size() &&
             cycle >= run_start + options.ctrl_writes[next_ctrl_write].first)
        write_ctrl(options.ctrl_writes[next_ctrl_write++].second);

      // Counter writes and reads
      while (next_counter_write < options.counter_writes.size() &&
             cycle >= run_start + options.counter_writes[next_counter_write].cycle) {
        Options::CounterWrite planned = options.counter_writes[next_counter_write++];
        write(counter_addr(planned.counter), planned.value, [&counter_trace, &cycle, planned]() {
          counter_trace.write(cycle, planned.counter, planned.value);
          std::printf("cycle %" PRIu64 ": %s counter written with %" PRIu64 "\n", cycle,
                      counter_name(planned.counter), planned.value);
        });
      }
      if (options.counter_reads && port.queued() == 0) {
        unsigned counters = sizeof CounterTrace::TRACED / sizeof CounterTrace::TRACED[0];
        read(counter_addr(CounterTrace::TRACED[next_counter_read++ % counters]));
      }
    }
    bool polling = phase == Phase::run || phase == Phase::drain || (phase == Phase::flush && !l2.flush_done());
    if (options.err_poll && !in_reset && !holding && port.queued() == 0 &&
        (error_follow_up || (polling && !error_poll_busy)))
      poll_error_log();
    while (!prefetch_reads.empty() && cycle >= prefetch_reads.front()) {
      prefetch_reads.pop_front();
      read(counter_addr(CNT_PF_ISSUED), [&](uint64_t issued) {
        if (ctrl & CTRL_VPF) return;
        prefetch_frozen = true;
        prefetches_frozen = issued;
      });
    }

    scoreboard.set_cycle(cycle);
    read_core(*dut, now);
    LsuInputs in{};
    in.satp = privilege.satp;
    in.priv = uint8_t(privilege.priv);
    in.sum = privilege.sum;
    in.mxr = privilege.mxr;
    try {
      if (core_running) driver->eval_inputs(now, in);
    } catch (const std::exception &error) {
      failures.fail(cycle, "core", error.what());
      abort_reason = "core model stopped";
    }
    if (switched) {
      in.satp = current.satp;
      in.priv = uint8_t(current.priv);
    }
    if (in_reset) {
      // Transfers offered on the handshake ports during reset must not be taken
      for (unsigned p = 0; p < LD_PIPES; p++) {
        in.ld_issue_valid[p] = true;
        in.ld_issue_ldq_idx[p] = uint8_t(rng() % 64);
        in.ld_issue_base[p] = rng();
        in.ld_issue_size[p] = uint8_t(rng() % 4);
      }
      in.st_issue_valid = true;
      in.st_issue_stq_idx = uint8_t(rng() % 48);
      in.st_issue_base = rng();
      in.st_data_valid = true;
      in.st_data_stq_idx = uint8_t(rng() % 48);
      in.st_data = rng();

      // Commits offered in reset must not be counted
      if (options.counter_reads) {
        for (unsigned p = 0; p < LD_PIPES; p++) in.commit_ld_valid[p] = true;
        in.commit_st_valid = true;
      }
    }
    apply_core(*dut, in);
    L2ToLsu from_l2 = l2.outputs();
    apply_link(*dut, from_l2, tlb.outputs());
    dut->i_rst_n = !in_reset;
    dut->i_reg_valid = port.valid();
    dut->i_reg_write = port.write_valid();
    dut->i_reg_addr = port.addr();
    dut->i_reg_wdata = port.wdata();
    if (options.reg_junk) {
      uint64_t junk = rng();
      uint64_t pick = rng();
      if (!port.write_valid()) {
        dut->i_reg_wdata = junk;
        if (!in_reset && (junk & 1) && error_held) junk_while_held++;
      }
      if (!port.valid()) {
        bool listed = pick & 2;
        dut->i_reg_write = pick & 1;
        dut->i_reg_addr = listed ? listed_addrs[(pick >> 8) % listed_addrs.size()] : uint16_t((pick >> 8) & 0xfff);
        if (!in_reset && listed && (pick & 1)) junk_writes++;
      }
    }
    dut->i_clk = 0;
    dut->eval();
    read_core(*dut, settled);
    irq_at[cycle % 8] = dut->o_err_irq;

    // Loads dispatched with a prediction of this cycle take its value late, so the inputs settle twice
    try {
      if (core_running && driver->late_inputs(settled, in)) {
        apply_core(*dut, in);
        dut->eval();
        read_core(*dut, settled);
      }
    } catch (const std::exception &error) {
      failures.fail(cycle, "core", error.what());
      abort_reason = "core model stopped";
    }
    LsuToL2 link{};
    LsuToTlb walk_port{};
    read_link(*dut, link, walk_port);

    if (!in_reset && link.req_valid && (link.req_op == REQ_READ_UNIQUE || link.req_op == REQ_UPGRADE))
      head_flushes.request(l2.cycle(), link.req_addr >> LINE_SHIFT);
    if (!in_reset && link.req_valid && (link.req_op == REQ_READ_SHARED || link.req_op == REQ_READ_UNIQUE)) {
      fetches.push_back({l2.cycle(), link.req_addr >> LINE_SHIFT,
                         unsigned((link.req_colour & 3) << 6 | ((link.req_addr >> LINE_SHIFT) & 63))});
      if (fetches.size() > 4096) fetches.pop_front();
      if (options.check_holdoff) holdoff.fetch(fetches.back().line, fetches.back().set, l2.cycle());
    }
    if (!in_reset) line_tracer.clock(l2.cycle(), link, from_l2);
    if (!in_reset && in.flush_valid) last_flush = cycle;
    if (!in_reset && link.req_valid && link.req_op == REQ_READ_SHARED && last_flush != UINT64_MAX &&
        cycle - last_flush <= 3)
      flush_misses++;

    // A ReadNC goes out at least one cycle after the o_head_started of its I/O load, one per start
    if (traced && !in_reset && link.req_valid && link.req_op == REQ_READ_NC) {
      if (io_starts == 0) failures.fail(cycle, "io", "ReadNC of " + hex(link.req_addr) + " without an earlier o_head_started");
      else io_starts--;
    }

    // Reset: every ready is low in every reset cycle and every valid from the second on, and the
    // register access that is offered throughout is taken in the first cycle its ready is high
    if (in_reset) {
      std::string loud = reset_violation(*dut, cycle == reset_begin);
      if (!loud.empty()) failures.fail(cycle, "reset", "high during reset: " + loud);
    }
    // The outputs of the first power-on cycle come from the random initial state
    port.sample(cycle, in_reset, in_reset && cycle == reset_begin && reset_begin > 0, dut->o_reg_ready,
                dut->o_reg_rvalid, dut->o_reg_rdata);
    if (!in_reset) {
      if (port.accepted() == accepted_at_reset && port.valid() && cycle == reset_until + 64) {
        failures.fail(cycle, "reset", "o_reg_ready still low 64 cycles after reset");
        abort_reason = "register port";
      }
      if (first_ready_cycle == 0 && settled.disp_ld_ready) {
        first_ready_cycle = cycle;
        std::printf("o_disp_ld_ready first high %" PRIu64 " cycles after reset\n", cycle - reset_until);
      }
    }

    // A store committed before a cycle in which the store path is empty is in the L1 under ownership
    if (core_model && core_running) {
      checker.set_time(core_model->cycle());
      if (settled.store_path_empty) checker.store_path_empty();
    }
    try {
      if (core_running) driver->sample_outputs(settled);
    } catch (const std::exception &error) {
      failures.fail(cycle, "core", error.what());
      abort_reason = "core model stopped";
    }
    if (core_running) chain.clock(cycle, in, settled);
    if (core_running) drains.clock(cycle, in, settled);
    if (!in_reset) occupancy.clock(in, settled);
    if (vp && core_running) vp->clock(cycle, in, settled);
    if (!in_reset) {
      ports.clock(in, settled, link, from_l2);
      port_history.push_back({cycle, ports.counts()});
      if (port_history.size() > 2 * READ_LAG + 2) port_history.pop_front();
    }
    counter_trace.record(cycle, ports.counts());

    // Run-time enables
    if (!in_reset && cycle >= pred_quiet_from)
      for (unsigned lane = 0; lane < DEC_LOADS; lane++)
        if (settled.pred_valid[lane])
          failures.fail(cycle, "ctrl", "o_pred_valid on lane " + std::to_string(lane) + " " +
                                           std::to_string(cycle - pred_quiet_from + CTRL_SETTLE) +
                                           " cycles after value prediction was disabled");
    bool mdp_settled = mdp_changed == 0 || cycle >= mdp_changed + MDP_SETTLE;
    if (mdp_settled && !(ctrl & CTRL_MDP)) mdp_off_loads += driver->loads_committed() - loads_seen;
    loads_seen = driver->loads_committed();
    if (driver->violations() > violations_seen) {
      uint64_t found = driver->violations() - violations_seen;
      violations_seen = driver->violations();
      if (!options.ctrl_writes.empty())
        std::printf("cycle %" PRIu64 ": violation with store sets %s\n", cycle, ctrl & CTRL_MDP ? "enabled" : "disabled");
      if (mdp_settled) (ctrl & CTRL_MDP ? mdp_on_violations : mdp_off_violations) += found;
    }

    if (!switches.empty() && core_running && vp->quiet() && settled.store_path_empty &&
        vp->last_load_pc() == switches.front().pc) {
      std::printf("cycle %" PRIu64 ": %s switch after the load at %s\n", cycle, switches.front().satp ? "satp" : "privilege",
                  hex(switches.front().pc).c_str());
      switch_space(switches.front().satp);
      switches.pop_front();
    }

    dut->i_clk = 1;
    dut->eval();
    if (context->errorCount() != errors_seen) {
      errors_seen = context->errorCount();
      // The unexpected message of --protocol-error-at must fire an assertion, in its cycle or soon after
      uint64_t unexpected = l2.protocol_error_sent();
      if (unexpected != UINT64_MAX && cycle >= unexpected && cycle <= unexpected + 4) {
        protocol_assertions++;
        std::printf("cycle %" PRIu64 ": RTL assertion on the unexpected message of cycle %" PRIu64 "\n", cycle, unexpected);
      } else {
        failures.fail(cycle, "rtl", "assertion or $error in the RTL (see the message above)");
      }
    }
    tlb.set_satp(in.satp);
    if (core_model) checker.set_time(core_model->cycle());
    l2.clock(link);
    tlb.clock(walk_port);
    cycle++;

    uint64_t committed = driver->loads_committed();
    if (options.window_to && !window_begin && committed >= options.window_from) {
      window_begin = cycle;
      window_stores_begin = driver->stores_committed();
    }
    if (options.window_to && !window_end && committed >= options.window_to) {
      window_end = cycle;
      window_stores_end = driver->stores_committed();
    }

    // Phases
    switch (phase) {
      case Phase::run:
        if (!in_reset && driver->done()) {
          phase = Phase::drain;
          phase_start = cycle;
          run_end = cycle;
          l2.stop_agent();
        }
        break;
      case Phase::drain:
        if (settled.store_path_empty && l2.idle() && tlb.idle() && cycle > phase_start + 20) {
          l2.start_final_flush();
          phase = Phase::flush;
          phase_start = cycle;
        } else if (cycle > phase_start + options.watchdog) {
          failures.fail(cycle, "end", std::string("store path not empty or link busy ") +
                                          std::to_string(options.watchdog) + " cycles after the last commit");
          abort_reason = "drain timeout";
        }
        break;
      case Phase::flush: {
        // The flush ends once the L1 holds no line and no prefetch is in flight, as PF_ISSUED against
        // PF_FILLED and PF_DROPPED shows. A prefetch that waits for an MSHR or a credit can still
        // bring a line in after the link went quiet, and the L2 then lists it in another round
        bool quiet = l2.flush_done() && l2.idle() && !error_poll_busy;
        if (!quiet) quiet_since = cycle + 1;
        if (quiet && !prefetch_check_busy && prefetches_idle_from != quiet_since) {
          prefetch_check_busy = true;
          uint64_t from = quiet_since;
          read(counter_addr(CNT_PF_ISSUED), [&](uint64_t value) { prefetch_counts[0] = value; });
          read(counter_addr(CNT_PF_FILLED), [&](uint64_t value) { prefetch_counts[1] = value; });
          read(counter_addr(CNT_PF_DROPPED), [&, from](uint64_t value) {
            prefetch_check_busy = false;
            prefetches_in_flight = int64_t(prefetch_counts[0] - prefetch_counts[1] - value);
            if (prefetches_in_flight == 0) prefetches_idle_from = from;
          });
        }
        if (quiet && prefetches_idle_from == quiet_since) {
          phase = Phase::registers;
          phase_start = cycle;
          for (uint16_t addr : {REG_CTRL, REG_ERR_STATUS, REG_ERR_ADDR, REG_ERR_INFO, REG_BUILD}) read(addr);
          for (unsigned counter = 0; counter < COUNTERS; counter++) read(counter_addr(counter));
        } else if (cycle > phase_start + options.watchdog + 16 * l2.stats().flush_lines_listed) {
          failures.fail(cycle, "end",
                        "final flush not done: " + std::to_string(l2.l1_lines()) + " lines still listed for the L1 of " +
                            std::to_string(l2.stats().flush_lines_listed) + " listed in " +
                            std::to_string(l2.stats().flush_rounds) + " rounds, link " + (l2.idle() ? "idle" : "busy") +
                            ", " + std::to_string(prefetches_in_flight) + " prefetches in flight at the last read");
          abort_reason = "flush timeout";
        }
        break;
      }
      case Phase::registers:
        if (port.idle()) phase = Phase::done;
        else if (cycle > phase_start + 200) {
          failures.fail(cycle, "registers", "register reads not answered");
          abort_reason = "register timeout";
        }
        break;
      case Phase::done:
        break;
    }
    if (cycle >= options.max_cycles) {
      failures.fail(cycle, "end", "cycle limit " + std::to_string(options.max_cycles) + " reached");
      abort_reason = "cycle limit";
    }
    if (driver->hung() && abort_reason.empty()) abort_reason = "watchdog";
    if (failures.count() > 50 && abort_reason.empty()) abort_reason = "too many failures";
    if (!abort_reason.empty()) break;
  }
  bool err_irq = dut->o_err_irq;
  dut->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  // End-of-run checks: memory, I/O order, then the error log and counters
  std::string counter_line;
  if (abort_reason.empty()) {
    scoreboard.set_cycle(cycle);
    ImpreciseErrors imprecise = scoreboard.imprecise_errors(last_reset_end);
    scoreboard.finish_trace();
    scoreboard.check_trace_image();
    // Doublewords the agent wrote end with the last write of the coherence order
    for (uint64_t dw : checker.doublewords())
      for (unsigned byte = 0; byte < 8; byte++) ref.write_physical(dw + byte, 1, checker.final_byte(dw + byte));
    scoreboard.check_memory(imprecise.lost_lines, &initial);
    scoreboard.check_io();
    if (device.pops() != ref.fifo_pops())
      failures.fail(cycle, "io", "the device FIFO was read " + std::to_string(device.pops()) + " times, the program committed " +
                                     std::to_string(ref.fifo_pops()) + " reads");
    if (io_starts != 0)
      failures.fail(cycle, "io", std::to_string(io_starts) + " I/O loads started without a ReadNC");
    if (release && !release->done()) failures.fail(cycle, "agent", "the release agent did not finish its rounds");
    if (options.check_holdoff) holdoff.finish(l2.line_events(), cycle);
#ifdef GL_HAVE_CORE_MODEL
    if (auto *core = dynamic_cast<CoreDriver *>(driver.get())) {
      std::string gap = core->core().interrupt_coverage_gap();
      if (!gap.empty()) failures.fail(cycle, "core", gap);
    }
#endif
    uint64_t status = values[REG_ERR_STATUS];
    if (options.err_poll)
      error_log.finish(imprecise, l2.errors(), l2.protocol_error_sent(), cycle, status, values[REG_ERR_ADDR],
                       values[REG_ERR_INFO], failures);
    else if (status & 2) failures.fail(cycle, "registers", "ERR_STATUS reports a message that no state expects");
    if (!options.err_poll && !imprecise.logged_first.empty()) {
      auto info_of = [](const ErrorEvent &event) -> uint64_t {
        return event.rsp_op == RSP_WB_ACK ? 2 : event.rsp_op == RSP_NC_ACK ? 3 : 1;
      };
      const ErrorEvent *logged = nullptr;
      std::string expected;
      for (size_t index : imprecise.logged_first) {
        const ErrorEvent &event = l2.errors()[index];
        if ((values[REG_ERR_ADDR] >> LINE_SHIFT) == event.line && values[REG_ERR_INFO] == info_of(event)) logged = &event;
        expected += (expected.empty() ? "" : " or ") + hex(event.line << LINE_SHIFT) + " source " +
                    std::to_string(info_of(event));
      }
      if (!(status & 1)) failures.fail(cycle, "registers", "ERR_STATUS does not log the injected imprecise error");
      else if (!logged)
        failures.fail(cycle, "registers", "ERR_ADDR " + hex(values[REG_ERR_ADDR]) + " ERR_INFO " +
                                              std::to_string(values[REG_ERR_INFO]) + ", first imprecise error was " +
                                              expected);
    } else if (!options.err_poll && (status & 1)) {
      bool precise = false;
      for (size_t index = 0; index < l2.errors().size(); index++)
        precise |= scoreboard.precise_error(index) && (values[REG_ERR_ADDR] >> LINE_SHIFT) == l2.errors()[index].line;
      failures.fail(cycle, "registers",
                    precise ? "ERR_STATUS logs the ownership error at " + hex(values[REG_ERR_ADDR]) +
                                  ", which an atomic took as its precise access fault"
                            : "ERR_STATUS logs an error that was never injected (ERR_ADDR " +
                                  hex(values[REG_ERR_ADDR]) + ")");
    }
    if (err_irq != ((status & 3) != 0))
      failures.fail(cycle, "registers", std::string("o_err_irq is ") + (err_irq ? "high" : "low") + " with ERR_STATUS " +
                                            hex(status));
    // Counters restart at a reset
    uint64_t counters[COUNTERS];
    for (unsigned counter = 0; counter < COUNTERS; counter++) counters[counter] = values[counter_addr(counter)];
    for (unsigned counter : CounterTrace::TRACED)
      counters[counter] = counter_trace.unwritten(counter, cycle, counters[counter]);
    CommittedCounts committed = committed_now();
    committed.loads -= at_reset.loads;
    committed.stores -= at_reset.stores;
    committed.used -= at_reset.used;
    committed.wrong -= at_reset.wrong;
    // A run without --build-bits is on a harness of the full build
    uint64_t build = options.build_bits >= 0 ? uint64_t(options.build_bits) : CTRL_RESET;
    counter_line = check_counters(counters, build, committed, ports.counts(), failures, cycle);
    if (prefetch_frozen && !(ctrl & CTRL_VPF) && counters[CNT_PF_ISSUED] != prefetches_frozen)
      failures.fail(cycle, "registers", "prefetches issued went from " + std::to_string(prefetches_frozen) + " to " +
                                            std::to_string(counters[CNT_PF_ISSUED]) +
                                            " while the prefetch engine was disabled");
  }
  if (options.reset_at && !mid_reset_done) failures.fail(cycle, "reset", "the run ended before the mid-run reset");
  if (options.protocol_error_at != UINT64_MAX && l2.protocol_error_sent() == UINT64_MAX)
    failures.fail(cycle, "l2", "the unexpected NcAck of --protocol-error-at was never sent");
  if (l2.protocol_error_sent() != UINT64_MAX && protocol_assertions == 0)
    failures.fail(cycle, "rtl", "no assertion fired on the unexpected NcAck of cycle " +
                                    std::to_string(l2.protocol_error_sent()));
  if (options.err_poll)
    std::printf("error log: %" PRIu64 " ERR_STATUS reads, %" PRIu64 " entries checked, %" PRIu64 " clears, %" PRIu64
                " decided by the lag of a flushed atomic's error\n",
                error_log.reads(), error_log.logged(), error_log.clears(), error_log.lag_decided());
  if (options.err_other_writes)
    std::printf("error log: error_log_holds=%" PRIu64 ", each logged error read again after writes with bit 0 set "
                "to CTRL, ERR_ADDR, ERR_INFO, BUILD and an unlisted address\n",
                error_holds);
  if (options.reg_junk)
    std::printf("register port: reg_junk_writes=%" PRIu64 " idle cycles driven as writes to listed registers\n",
                junk_writes);
  if (options.reg_junk && options.err_poll)
    std::printf("error log: error_log_junk_cycles=%" PRIu64 " cycles with write data bit 0 set and no write while "
                "the log held an error\n",
                junk_while_held);
  if (options.tlb_answer_at_reset && mid_reset_done && tlb.stats().answered_at_reset == 0)
    failures.fail(cycle, "tlb", "no walk was in flight to answer at the mid-run reset");
  if (options.counter_reads)
    std::printf("counter reads: %" PRIu64 " checked exactly, %" PRIu64 " in the first three cycles after the mid-run reset\n",
                exact_reads_checked, counter_reads_after_reset);
  if (options.counter_reads && exact_reads_checked == 0)
    failures.fail(cycle, "counters", "no counter read was checked");
  if (options.reset_at && options.counter_reads && counter_reads_after_reset == 0)
    failures.fail(cycle, "counters", "no counter read came in the first three cycles after the mid-run reset");
  if (counter_trace.writes() < options.counter_writes.size())
    failures.fail(cycle, "counters", "only " + std::to_string(counter_trace.writes()) + " of " +
                                         std::to_string(options.counter_writes.size()) + " counter writes were taken");
  if (options.reg_traffic && counter_reads_checked == 0)
    failures.fail(cycle, "registers", "no counter read in the run was checked against the port events");
  if (options.reg_traffic && options.reset_at && port.answered_in_reset() == 0)
    failures.fail(cycle, "reset", "no register read was in flight when the mid-run reset came");
  if (!switches.empty()) failures.fail(cycle, "switch", "the run ended before the switch after " + hex(switches.front().pc));

  // Figures
  uint64_t cycles = (run_end > run_start ? run_end : cycle) - run_start;
  uint64_t loads = driver->loads_committed();
  double fill_bw = l2.stats().fill_bandwidth();
  double load_to_use = chain.average();
  double lpc_window = window_end > window_begin && options.window_to > options.window_from
                          ? double(options.window_to - options.window_from) / double(window_end - window_begin)
                          : 0;
  double spc_window = lpc_window > 0 ? double(window_stores_end - window_stores_begin) / double(window_end - window_begin)
                                     : 0;
  for (const Target &target : options.targets) {
    bool known = false;
    double value = figure(target.figure, double(cycles), double(loads), fill_bw, load_to_use, known);
    if (target.figure == "lpc_window" || target.figure == "spc_window") {
      known = window_end != 0;
      value = target.figure == "lpc_window" ? lpc_window : spc_window;
    }
    if (target.figure == "mdp_on_violations" || target.figure == "mdp_off_violations") {
      known = core_model != nullptr;
      value = double(target.figure == "mdp_on_violations" ? mdp_on_violations : mdp_off_violations);
    }
    if (target.figure == "mdp_off_violation_pct") {
      known = core_model != nullptr && mdp_off_loads != 0;
      value = known ? 100.0 * double(mdp_off_violations) / double(mdp_off_loads) : 0;
    }
    if (target.figure == "pf_filled" || target.figure == "pf_issued") {
      known = phase == Phase::done;
      value = double(values[counter_addr(target.figure == "pf_filled" ? CNT_PF_FILLED : CNT_PF_ISSUED)]);
    }
    if (target.figure == "vp_coverage_range")
      known = vp && vp_range.second && vp->range_coverage(vp_range.first, vp_range.second, value);
    if (target.figure == "violations" || target.figure == "exposed" || target.figure == "agent_values") {
      known = core_model != nullptr;
      value = target.figure == "violations" ? double(driver->violations())
              : target.figure == "exposed"  ? double(driver->exposed())
                                            : double(checker.stats().agent_values);
    }
    if (!known && core_model) known = run_count(target.figure, core_model->stats(), checker.stats(), value);
    if (target.figure == "flush_misses") {
      known = true;
      value = double(flush_misses);
    }
    if (target.figure == "head_flush_requests") {
      known = core_model != nullptr;
      value = double(head_flushes.meetings());
    }
    if (target.figure == "ownership_error_faults" || target.figure == "flushed_atomic_errors") {
      known = traced;
      value = double(target.figure == "ownership_error_faults" ? scoreboard.stats().ownership_error_faults
                                                               : scoreboard.stats().flushed_atomic_errors);
    }
    if (target.figure == "error_log_entries" || target.figure == "error_log_lag") {
      known = options.err_poll;
      value = double(target.figure == "error_log_entries" ? error_log.logged() : error_log.lag_decided());
    }
    if (target.figure == "error_log_holds") {
      known = options.err_other_writes;
      value = double(error_holds);
    }
    if (target.figure == "reg_junk_writes") {
      known = options.reg_junk;
      value = double(junk_writes);
    }
    if (target.figure == "error_log_junk_cycles") {
      known = options.reg_junk && options.err_poll;
      value = double(junk_while_held);
    }
    if (target.figure == "satp_switches" || target.figure == "satp_switch_walks") {
      known = true;
      value = double(target.figure == "satp_switches" ? satp_switches : satp_switch_walks);
    }
    if (target.figure == "ldq_peak" || target.figure == "stq_peak") {
      known = occupancy.known();
      value = double(target.figure == "ldq_peak" ? occupancy.load_peak() : occupancy.store_peak());
    }
    if (target.figure == "walks" || target.figure == "fills_in_flight_max" || target.figure == "read_shared" ||
        target.figure == "writebacks_in_flight_max" || target.figure == "flush_rounds") {
      known = true;
      value = target.figure == "walks"                 ? double(tlb.stats().walks)
              : target.figure == "fills_in_flight_max" ? double(l2.stats().max_fills_in_flight)
              : target.figure == "read_shared"         ? double(ports.counts().read_shared)
              : target.figure == "flush_rounds"        ? double(l2.stats().flush_rounds)
                                                       : double(l2.stats().max_writebacks);
    }
    if (target.figure == "refetches") {
      known = true;
      value = double(ports.counts().refetches);
    }
    if (target.figure == "store_drain_max") {
      known = drains.drains() != 0;
      value = double(drains.longest());
    }
    if (!known && (target.figure.rfind("vp_", 0) == 0 || target.figure == "pred_latency"))
      known = vp && vp->figure(target.figure, value);
    if (!known) {
      failures.fail(cycle, "target", "figure " + target.figure + " was not measured", "target:" + target.figure);
      continue;
    }
    bool met = target.at_least ? value >= target.value : value <= target.value;
    if (!met)
      failures.fail(cycle, "target",
                    target.figure + " = " + std::to_string(value) + ", target " + (target.at_least ? ">= " : "<= ") +
                        std::to_string(target.value),
                    "target:" + target.figure);
  }

  std::printf("%s\n", driver->summary().c_str());
  std::printf("%s\n", l2.summary().c_str());
  if (vp) std::printf("%s\n", vp->summary().c_str());
  double range_coverage = 0;
  if (vp && vp_range.second && vp->range_coverage(vp_range.first, vp_range.second, range_coverage))
    std::printf("vp_coverage_range=%.2f%% over the loads from %s to %s\n", range_coverage,
                options.vp_range_from.c_str(), options.vp_range_to.c_str());
  if (options.check_holdoff) std::printf("%s\n", holdoff.summary().c_str());
  if (options.interrupt_sweep)
    std::printf("head interrupts within 4 cycles of an ownership request for the line: %" PRIu64 "\n",
                head_flushes.meetings());
  if (options.flush_rate > 0)
    std::printf("ReadShared requests in the 3 cycles after a flush: %" PRIu64 "\n", flush_misses);
  if (device.pops()) std::printf("device FIFO reads %" PRIu64 "\n", device.pops());
  if (drains.drains()) std::printf("%s\n", drains.summary().c_str());
  if (core_model) std::printf("%s\n", checker.summary().c_str());
  if (!options.ctrl_writes.empty())
    std::printf("violations with store sets enabled %" PRIu64 ", disabled %" PRIu64 " in %" PRIu64 " committed loads\n",
                mdp_on_violations, mdp_off_violations, mdp_off_loads);
  std::printf("tlb: %" PRIu64 " walks, %" PRIu64 " page faults, %" PRIu64 " out of order; scoreboard: %" PRIu64
              " loads checked, %" PRIu64 " lines compared, %" PRIu64 " store-path checks, %" PRIu64
              " atomic faults on an ownership error, %" PRIu64 " ownership errors of flushed atomics\n",
              tlb.stats().walks, tlb.stats().page_faults, tlb.stats().out_of_order, scoreboard.stats().loads_checked,
              scoreboard.stats().lines_compared, scoreboard.stats().store_path_checks,
              scoreboard.stats().ownership_error_faults, scoreboard.stats().flushed_atomic_errors);
  if (!counter_line.empty()) std::printf("%s\n", counter_line.c_str());
  if (options.reg_traffic)
    std::printf("register port: %" PRIu64 " accesses, %" PRIu64 " reads answered in the first cycle of a reset, %" PRIu64
                " counter reads checked against the port events\n",
                port.accepted(), port.answered_in_reset(), counter_reads_checked);
  char text[400];
  std::string windows;
  if (lpc_window > 0) {
    std::snprintf(text, sizeof text, " lpc_window=%.3f spc_window=%.3f", lpc_window, spc_window);
    windows = text;
  }
  std::string use = "n/a";
  if (load_to_use > 0) {
    std::snprintf(text, sizeof text, "%.3f", load_to_use);
    use = text;
  }
  std::snprintf(text, sizeof text,
                "cycles=%" PRIu64 " loads=%" PRIu64 " lpc=%.3f%s fill_bw=%.2fB/c (%.1f%% of 32) load_to_use=%s (%" PRIu64
                " dependent loads)",
                cycles, loads, cycles ? double(loads) / double(cycles) : 0.0, windows.c_str(), fill_bw,
                100.0 * fill_bw / 32.0, use.c_str(), chain.count());
  std::string figures = text;
  if (core_model) {
    std::snprintf(text, sizeof text, " violations=%" PRIu64 " exposed=%" PRIu64 " agent_values=%" PRIu64,
                  driver->violations(), driver->exposed(), checker.stats().agent_values);
    figures += text;
  }
  if (vp) figures += vp->figures();
  // Every failing check by name, for the runner's known-failures match
  for (const auto &check : failures.checks()) {
    std::string key = check.first;
    for (char &letter : key)
      if (letter == ' ') letter = '_';
    std::printf("CHECK-FAILED %s %s %" PRIu64 "\n", options.name.c_str(), key.c_str(), check.second);
  }
  if (failures.failed()) {
    std::printf("FAIL %s %s: %" PRIu64 " failures, first: %s\n", options.name.c_str(), figures.c_str(), failures.count(),
                failures.first().c_str());
    return 1;
  }
  std::printf("PASS %s %s\n", options.name.c_str(), figures.c_str());
  return 0;
}
