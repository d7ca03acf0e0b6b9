// Test case setup and expected results

#include "tb_case.h"

#include <cstddef>
#include <cstdio>

#include "mw_ref_model.h"

// Hold the header's structures to its offsets
static_assert(sizeof(mw_desc) == MW_DESC_BYTES, "descriptor size");
static_assert(offsetof(mw_desc, ctrl) == MW_DESC_CTRL, "descriptor control word");
static_assert(offsetof(mw_desc, tag) == MW_DESC_TAG, "descriptor tag");
static_assert(offsetof(mw_desc, m) == MW_DESC_M, "descriptor M");
static_assert(offsetof(mw_desc, n) == MW_DESC_N, "descriptor N");
static_assert(offsetof(mw_desc, h) == MW_DESC_H, "descriptor H");
static_assert(offsetof(mw_desc, w) == MW_DESC_W, "descriptor W");
static_assert(offsetof(mw_desc, alpha) == MW_DESC_ALPHA, "descriptor alpha");
static_assert(offsetof(mw_desc, beta) == MW_DESC_BETA, "descriptor beta");
static_assert(offsetof(mw_desc, x_addr) == MW_DESC_X_ADDR, "descriptor x address");
static_assert(offsetof(mw_desc, y_addr) == MW_DESC_Y_ADDR, "descriptor y address");
static_assert(offsetof(mw_desc, lane_table) == MW_DESC_LANE_TABLE, "descriptor lane table");
static_assert(offsetof(mw_desc, tile_table) == MW_DESC_TILE_TABLE, "descriptor tile table");
static_assert(sizeof(mw_lane_entry) == MW_LT_ENTRY_BYTES, "lane table entry size");
static_assert(offsetof(mw_lane_entry, values) == MW_LT_VALUES, "lane table values");
static_assert(offsetof(mw_lane_entry, indices) == MW_LT_INDICES, "lane table indices");
static_assert(offsetof(mw_lane_entry, structure) == MW_LT_STRUCTURE, "lane table structure");
static_assert(sizeof(mw_record) == MW_RECORD_BYTES, "record size");
static_assert(offsetof(mw_record, tag) == MW_REC_TAG, "record tag");
static_assert(offsetof(mw_record, status) == MW_REC_STATUS, "record status");
static_assert(offsetof(mw_record, unit) == MW_REC_UNIT, "record unit");
static_assert(offsetof(mw_record, flags) == MW_REC_FLAGS, "record flags");
static_assert(offsetof(mw_record, detail) == MW_REC_DETAIL, "record detail");
static_assert(offsetof(mw_record, cycles) == MW_REC_CYCLES, "record cycles");
static_assert(offsetof(mw_record, nonzeros) == MW_REC_NONZEROS, "record nonzeros");
static_assert(sizeof(MW_TT_WORD(0, 0)) == MW_TT_WORD_BYTES, "tile table word size");

// Held transfer of a watchdog case
static bool load_watch(const JsonValue &item, size_t index, WatchHold &watch, std::string &error) {
  static const std::pair<const char *, HoldKind> kinds[] = {
      {"descriptor_address", HoldKind::kReadAddress}, {"descriptor_data", HoldKind::kReadData},
      {"record_address", HoldKind::kWriteAddress},    {"record_data", HoldKind::kWriteData},
      {"record_response", HoldKind::kWriteResponse},  {"y_response", HoldKind::kWriteResponse},
      {"y_address", HoldKind::kWriteAddress},
  };
  if (watch.present) {
    error = "a second held transfer, and only one job of a case may hold one";
    return false;
  }
  watch.present = true;
  watch.job = index;
  watch.transfer = item.at("transfer").as_string();
  for (const auto &kind : kinds) {
    if (watch.transfer == kind.first) watch.kind = kind.second;
  }
  watch.error = watch.transfer == "record_error";
  if (watch.kind == HoldKind::kNone && !watch.error) {
    error = "unknown held transfer '" + watch.transfer + "'";
    return false;
  }
  watch.addr = static_cast<uint64_t>(item.at("addr").as_int());
  watch.skip = static_cast<unsigned>(item.at("skip").as_int(0));
  watch.timeout = static_cast<uint32_t>(item.at("timeout").as_int(0));
  watch.release = static_cast<uint64_t>(item.at("release").as_int(0));
  watch.fatal = item.at("fatal").kind == JsonValue::kBool && item.at("fatal").boolean;
  if (item.has("records")) watch.records = static_cast<int>(item.at("records").as_int());
  if (item.has("consumed")) watch.consumed = static_cast<int>(item.at("consumed").as_int());
  watch.edge = item.at("edge").kind == JsonValue::kBool && item.at("edge").boolean;
  if (item.has("timeout_write")) {
    watch.timeout_after = item.at("timeout_write").at("after").as_int();
    watch.timeout_value = static_cast<uint32_t>(item.at("timeout_write").at("value").as_int());
    if (item.at("timeout_write").has("below_count"))
      watch.below_count = item.at("timeout_write").at("below_count").as_int();
  }
  watch.late_event = item.at("late_event").kind == JsonValue::kBool && item.at("late_event").boolean;
  watch.resume_halted = item.at("resume_halted").kind == JsonValue::kBool && item.at("resume_halted").boolean;
  watch.resume_qreq = item.at("resume_qreq").kind == JsonValue::kBool && item.at("resume_qreq").boolean;
  if (watch.resume_qreq && !watch.resume_halted) {
    error = "a resume held by a quiescence request needs resume_halted";
    return false;
  }
  watch.ring_sizes = item.at("ring_sizes").kind == JsonValue::kBool && item.at("ring_sizes").boolean;
  watch.error_cycle = item.at("error_cycle").kind == JsonValue::kBool && item.at("error_cycle").boolean;
  if (watch.error_cycle && (!watch.error || watch.release == 0)) {
    error = "a record error checked to the cycle needs its response held with release";
    return false;
  }
  watch.after_stop = item.at("after_stop").kind == JsonValue::kBool && item.at("after_stop").boolean;
  watch.reset = item.at("reset").kind == JsonValue::kBool && item.at("reset").boolean;
  if (item.has("qreq")) {
    watch.qreq = true;
    watch.qreq_offset = item.at("qreq").as_int();
  }
  watch.post_after_y = item.at("post_after_y").kind == JsonValue::kBool && item.at("post_after_y").boolean;
  if (item.has("record_error_at")) {
    watch.race = true;
    watch.race_offset = item.at("record_error_at").as_int();
  }
  watch.race_exact = item.at("record_error_exact").kind == JsonValue::kBool && item.at("record_error_exact").boolean;
  if (watch.race_exact && !watch.race) {
    error = "a record error judged to the cycle needs record_error_at";
    return false;
  }
  if (item.has("meet_at")) {
    watch.meet = true;
    watch.meet_offset = item.at("meet_at").as_int();
  }
  if (watch.meet && (watch.kind != HoldKind::kReadData || !watch.post_after_y || !watch.fatal)) {
    error = "meeting watches need a held descriptor beat of a job posted after the first y burst";
    return false;
  }
  if (watch.race && (watch.kind != HoldKind::kReadData || index == 0 || !watch.fatal)) {
    error = "a record error raced against the descriptor watch needs a held descriptor beat of a later job";
    return false;
  }
  if (watch.edge && (watch.fatal || watch.error || watch.timeout == 0)) {
    error = "a held transfer released at the TIMEOUT edge needs a TIMEOUT and no fatal stop";
    return false;
  }
  if ((watch.after_stop || watch.reset || watch.qreq || watch.resume_halted || watch.ring_sizes) && !watch.fatal) {
    error = "writes after the stop, a reset or a request around it need a fatal stop";
    return false;
  }
  if (watch.late_event && (!watch.fatal || watch.error || watch.timeout == 0 || watch.timeout_after >= 0)) {
    error = "a held transfer released as its watch reaches TIMEOUT needs a TIMEOUT and a fatal stop";
    return false;
  }
  if (watch.below_count >= 0 && (!watch.fatal || watch.error)) {
    error = "a TIMEOUT written at the running count needs a watch that stops the engine";
    return false;
  }
  return true;
}

bool load_case(const std::string &base, int lanes, int tile_entries, CaseSetup &setup,
               std::string &error) {
  JsonValue root;
  if (!parse_json_file(base + ".json", root, error)) return false;
  if (!setup.image.load_image(base + ".img", error)) return false;

  size_t slash = base.find_last_of('/');
  setup.name = slash == std::string::npos ? base : base.substr(slash + 1);
  setup.build = root.at("build").as_string();
  setup.dring_base = root.at("dring_base").as_int();
  setup.dring_size = static_cast<uint32_t>(root.at("dring_size").as_int());
  setup.cring_base = root.at("cring_base").as_int();
  setup.cring_size = static_cast<uint32_t>(root.at("cring_size").as_int());
  setup.ecc_saturate = root.at("ecc_saturate").kind == JsonValue::kBool && root.at("ecc_saturate").boolean;

  // Jobs and their injected responses
  const JsonValue &jobs = root.at("jobs");
  for (size_t index = 0; index < jobs.items.size(); index++) {
    const JsonValue &entry = jobs.items[index];
    JobInfo job;
    job.desc_addr = entry.at("desc_addr").as_int();
    job.tag = static_cast<uint32_t>(entry.at("tag").as_int());
    job.b32 = entry.at("prec").as_string("b64") == "b32";
    job.block = entry.at("fmt").as_string("row") == "block";
    job.m = static_cast<uint32_t>(entry.at("m").as_int());
    job.y_addr = entry.at("y_addr").as_int();
    job.expect_status = static_cast<int>(entry.at("expect_status").as_int());
    job.or_discarded = entry.at("or_discarded").kind == JsonValue::kBool &&
                       entry.at("or_discarded").boolean;
    job.or_no_record = entry.at("or_no_record").kind == JsonValue::kBool && entry.at("or_no_record").boolean;
    if (entry.has("watch") && !load_watch(entry.at("watch"), index, setup.watch, error)) {
      error = base + ".json: job " + std::to_string(index) + ": " + error;
      return false;
    }
    for (const auto &item : entry.at("inject").items) {
      AxiInjection injection;
      std::string kind = item.at("kind").as_string();
      if (kind != "rresp" && kind != "bresp" && kind != "rlast") {
        error = base + ".json: job " + std::to_string(index) + " injects an unknown kind '" + kind + "'";
        return false;
      }
      injection.write = kind == "bresp";
      injection.early_last = kind == "rlast";
      injection.addr = item.at("addr").as_int();
      injection.resp = static_cast<unsigned>(item.at("resp").as_int(2));
      injection.job = static_cast<int>(index);
      job.inject.push_back(injection);
    }

    // SECDED injection, record detail and slow reads
    if (entry.has("ecc")) {
      const JsonValue &ecc = entry.at("ecc");
      job.ecc.present = true;
      job.ecc.entry = static_cast<uint32_t>(ecc.at("entry").as_int());
      job.ecc.inject = static_cast<uint32_t>(ecc.at("inject").as_int());
      job.ecc.corrected_min = static_cast<uint32_t>(ecc.at("corrected").items.at(0).as_int());
      job.ecc.corrected_max = static_cast<uint32_t>(ecc.at("corrected").items.at(1).as_int());
      job.ecc.uncorrectable = ecc.at("uncorrectable").kind == JsonValue::kBool && ecc.at("uncorrectable").boolean;
      job.ecc.reads = static_cast<uint32_t>(ecc.at("reads").as_int(0));
    }
    if (entry.has("expect_detail")) {
      job.has_detail = true;
      job.expect_detail = static_cast<uint64_t>(entry.at("expect_detail").as_int());
    }
    if (entry.has("expect_unit")) {
      job.has_unit = true;
      job.expect_unit = static_cast<unsigned>(entry.at("expect_unit").as_int());
    }
    job.write_detail = entry.at("write_detail").kind == JsonValue::kBool && entry.at("write_detail").boolean;
    if (entry.has("slow_reads")) {
      for (const auto &item : entry.at("slow_reads").items) {
        SlowRegion region;
        region.addr = static_cast<uint64_t>(item.at("addr").as_int());
        region.bytes = static_cast<uint64_t>(item.at("bytes").as_int());
        region.extra = static_cast<unsigned>(item.at("extra").as_int());
        job.slow_reads.push_back(region);
      }
    }

    if (entry.has("hold")) {
      if (setup.held_job() >= 0) {
        error = base + ".json: job " + std::to_string(index) + " holds a read, and only one job of a case may";
        return false;
      }
      job.hold = true;
      job.hold_addr = static_cast<uint64_t>(entry.at("hold").at("addr").as_int());
      job.hold_timeout = static_cast<uint32_t>(entry.at("hold").at("timeout").as_int());
    }

    // Nonzeros the packer dealt to each lane
    if (entry.has("lane_nnz")) {
      for (const auto &item : entry.at("lane_nnz").items) job.lane_nnz.push_back(static_cast<uint64_t>(item.as_int()));
    }

    // Traffic and tiles for the completion bound
    if (entry.has("beats")) job.beats = static_cast<uint64_t>(entry.at("beats").as_int());
    if (entry.has("tiles")) job.tiles = static_cast<uint64_t>(entry.at("tiles").as_int());

    // Descriptor fields the monitors need
    uint32_t control = static_cast<uint32_t>(setup.image.read_le(job.desc_addr + MW_DESC_CTRL, 4));
    job.fence = (control & MW_DESC_FENCE) != 0;
    job.irq = (control & MW_DESC_IRQ) != 0;
    job.n = static_cast<uint32_t>(setup.image.read_le(job.desc_addr + MW_DESC_N, 4));
    job.x_addr = setup.image.read_le(job.desc_addr + MW_DESC_X_ADDR, 8);
    job.lane_table = setup.image.read_le(job.desc_addr + MW_DESC_LANE_TABLE, 8);
    job.tile_table = setup.image.read_le(job.desc_addr + MW_DESC_TILE_TABLE, 8);
    setup.jobs.push_back(job);
  }
  if (setup.jobs.empty()) {
    error = base + ".json has no jobs";
    return false;
  }

  // Run the reference model in job order on its own copy of the image
  MwMem model_memory;
  std::string model_error;
  if (!model_memory.load_img(base + ".img", &model_error)) {
    error = "reference model cannot load the image: " + model_error;
    return false;
  }
  for (size_t index = 0; index < setup.jobs.size(); index++) {
    JobInfo &job = setup.jobs[index];
    MwJobResult result = mw_ref_run_job(model_memory, job.desc_addr, lanes, tile_entries);
    job.nnz = result.nnz;
    job.model_status = result.status;
    if (result.status == MW_ST_OK) {
      job.expected_y.resize(job.y_bytes());
      model_memory.read(job.y_addr, job.expected_y.data(), job.expected_y.size());
    }

    // Expect the lane and walk-order tile of a column range error, and hold the packer's plant to them
    if (result.status == MW_ST_COLUMN_RANGE && job.expect_status == MW_ST_COLUMN_RANGE) {
      if ((job.has_unit && job.expect_unit != result.unit) || (job.has_detail && job.expect_detail != result.detail)) {
        error = base + ".json: job " + std::to_string(index) + " plants its column index on lane " +
                std::to_string(job.expect_unit) + " in tile " + std::to_string(job.expect_detail) +
                ", the model finds it on lane " + std::to_string(result.unit) + " in tile " +
                std::to_string(result.detail);
        return false;
      }
      job.has_unit = true;
      job.expect_unit = result.unit;
      job.has_detail = true;
      job.expect_detail = result.detail;
    }
    if (job.inject.empty() && !job.ecc.present && !job.hold && job.expect_status != kNoRecord &&
        result.status != job.expect_status &&
        !job.or_discarded) {
      std::printf("  note: job %zu of %s expects status %d, the model predicts %d\n", index,
                  setup.name.c_str(), job.expect_status, result.status);
    }
  }
  return true;
}
