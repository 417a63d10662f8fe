"""Command line of the model."""

import argparse
import sys

from . import capfile, capture, timing


def capture_command(args):
    print(f"model: reading {args.stimulus}")
    stimulus = capfile.read_stimulus(args.stimulus)
    out = capture.run(stimulus)
    lines = capfile.event_lines(out)
    with open(args.events, "w") as stream:
        stream.write("".join(line + "\n" for line in lines))
        stream.write(f"END {stimulus.samples}\n")
    print(f"model: {stimulus.samples} samples, {out.accepted} edges ({out.missing} with a missing line), "
          f"{len(out.tokens)} tokens, {sum(out.misses.values())} window misses, "
          f"{len(out.cal_hits)} calibration hit cycles")

    # Tag times on the linear reset table, counting from sample 0
    if args.tags:
        table = timing.linear_table()
        tables = [[table] * capture.LINES] * 2
        offset = timing.signed_offset(args.offset)
        with open(args.tags, "w") as stream:
            for edge in out.edges:
                time = timing.tag_time(edge, edge.sample, tables, offset)
                stream.write(f"{edge.sample} {edge.falling} {time:015x}\n")
        print(f"model: tag times written to {args.tags}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="hl_model")
    commands = parser.add_subparsers(dest="command", required=True)
    capture_parser = commands.add_parser("capture", help="predict capture events from a stimulus file")
    capture_parser.add_argument("stimulus")
    capture_parser.add_argument("events")
    capture_parser.add_argument("--tags", help="also write tag times on the linear table")
    capture_parser.add_argument("--offset", type=lambda text: int(text, 0), default=0,
                                help="channel offset register value for --tags")
    args = parser.parse_args(argv)
    return capture_command(args)


if __name__ == "__main__":
    sys.exit(main())
