// Runs the reference model alone over case files and checks it against the transmitted DCIs
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "tb_case.h"
#include "tb_ref.h"

namespace {

// Planning takes no time here: every window is published at once and an empty one is cancelled.
void publish_all(tb::Reference& reference, const std::vector<tb::RefContext*>& contexts) {
  for (tb::RefContext* context : contexts) {
    reference.publish(*context);
    if (context->decodes.empty()) reference.cancel(context->cell, context->context);
  }
}

bool check_case(const std::string& path, std::string& why) {
  tb::Case test;
  if (!tb::read_case(path, test, why)) return false;
  tb::Reference reference;
  std::vector<kpd::Result> hits;
  std::vector<tb::ExpectedDci> truth;
  // A tick started with a delay of two or more cycles comes after the next APB write completes.
  std::vector<const tb::Event*> order;
  for (size_t i = 0; i < test.events.size(); ++i) {
    const tb::Event& event = test.events[i];
    if (event.kind == tb::EventKind::kTick && event.async && event.delay >= 2 && i + 1 < test.events.size()) {
      order.push_back(&test.events[++i]);
      order.push_back(&event);
    } else {
      order.push_back(&event);
    }
  }
  for (const tb::Event* next : order) {
    const tb::Event& event = *next;
    switch (event.kind) {
      case tb::EventKind::kApbWrite:
        reference.apb_write(event.address, event.data);
        break;
      case tb::EventKind::kTick:
        // Windows closed by now are decoded and freed before the next plan, as the design
        // would have done unless its decoders lag behind.
        for (tb::RefContext* context : reference.live_contexts()) {
          if (!context->closed && !context->decodes.empty()) continue;
          for (const kpd::Descriptor& descriptor : context->decodes) {
            tb::ModelDecode decode = reference.run(*context, descriptor);
            if (decode.result.hit) hits.push_back(decode.result);
          }
          reference.release(context->cell, context->context);
        }
        reference.tick(event.tick_mask, event.frame, event.slot, event.bwp);
        publish_all(reference, reference.plan(reference.pending().cells));
        break;
      case tb::EventKind::kBeats:
        for (const tb::LlrBeat& beat : event.beats) reference.beat(beat);
        break;
      case tb::EventKind::kDci:
        truth.push_back(event.dci);
        break;
      case tb::EventKind::kDrain:
        for (tb::RefContext* context : reference.live_contexts()) {
          for (const kpd::Descriptor& descriptor : context->decodes) {
            tb::ModelDecode decode = reference.run(*context, descriptor);
            if (decode.result.hit) hits.push_back(decode.result);
          }
          reference.release(context->cell, context->context);
        }
        break;
      case tb::EventKind::kReset:
        reference.reset();
        break;
      case tb::EventKind::kDpReset:
        reference.dp_reset();
        break;
      default:
        break;
    }
  }
  if (std::getenv("TB_CASE_VERBOSE"))
    for (const kpd::Result& hit : hits) std::printf("  hit %s\n", tb::describe(hit).c_str());
  tb::GroundTruthReport report = tb::compare_with_truth(hits, truth);
  if (!report.errors.empty()) {
    why = report.errors.front();
    if (report.errors.size() > 1) why += " (+" + std::to_string(report.errors.size() - 1) + " more)";
    return false;
  }
  std::printf("  %s: %d of %d transmitted DCIs found, %d aliases\n", test.name.c_str(), report.found,
              report.expected, report.aliases);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  int passed = 0;
  int failed = 0;
  for (int i = 1; i < argc; ++i) {
    std::string path = argv[i];
    std::string name = path.substr(path.find_last_of('/') + 1);
    name = "model_" + name.substr(0, name.find('.'));
    std::string why;
    if (check_case(path, why)) {
      std::printf("PASS %s\n", name.c_str());
      ++passed;
    } else {
      std::printf("FAIL %s: %s\n", name.c_str(), why.c_str());
      ++failed;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
