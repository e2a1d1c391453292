"""Write the files of the top-level cases into an output folder."""

import argparse
import copy
import json
import os
import sys
import time

from . import case, debug, randomplan, reenable, regmap, replay


def load(path):
    with open(path) as handle:
        return json.load(handle)


def build_one(definition, outdir, registers):
    started = time.time()
    if "random" in definition:
        definition = randomplan.expand(definition)
    if "slots" in definition:
        definition = randomplan.expand_slots(definition)
    if "after_enable" in definition:
        summary, frames = reenable.build(definition, outdir, registers)
        print(f"  {definition['name']}: re-enabled {frames} frames after the first reference", flush=True)
    elif "same_as_unstopped" in definition:
        summary = replay.build(definition, outdir, registers)
    elif "debug" in definition:
        summary = debug.build(definition, outdir, registers)
    else:
        summary = case.build(definition, outdir, registers)
    settings = definition.get("settings", {})
    if settings.get("reset_at"):
        # The second run starts after the reset with its own frame reference, and runs the
        # case's own plan again unless the definition gives one for after the reset
        again = copy.deepcopy(definition)
        again.pop("debug", None)
        if "after_reset" in definition:
            again.pop("after_reset")
            again.update(copy.deepcopy(definition["after_reset"]))
            again["settings"] = {**settings, **definition["after_reset"].get("settings", {})}
        again_settings = again.setdefault("settings", {})
        start = settings.get("counter_start", case.DEFAULTS["counter_start"])
        again_settings["counter_start"] = start + settings["reset_at"] + 4 * case.DEFAULTS["reset_length"] + 4096
        again_settings["reset_at"] = 0
        for name in ("reset_trigger", "reset_on_read", "reset_on_read_data", "read_hold", "write_hold", "payload_hold"):
            again_settings.pop(name, None)
        case.build(again, os.path.join(outdir, "after_reset"), registers)
    print(f"  {definition['name']}: {summary['descriptors']} descriptors, {summary['payloads']} payloads, "
          f"{summary['samples']} samples in {time.time() - started:.1f} s", flush=True)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", required=True, help="C register header")
    parser.add_argument("--cases", required=True, help="folder of case definitions")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("names", nargs="*", help="cases to build, all when empty")
    arguments = parser.parse_args(argv)
    registers = regmap.RegisterMap(arguments.header)
    names = arguments.names or sorted(name[:-5] for name in os.listdir(arguments.cases) if name.endswith(".json"))
    for name in names:
        definition = debug.with_base(load(os.path.join(arguments.cases, name + ".json")), arguments.cases)
        definition.setdefault("name", name)
        build_one(definition, os.path.join(arguments.out, name), registers)
    return 0


if __name__ == "__main__":
    sys.exit(main())
