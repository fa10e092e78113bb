import sys
from pathlib import Path

from pnr_report import Missing, metric


def main():
    layout, design, work = sys.argv[1], sys.argv[2], Path(sys.argv[3])
    logs = work / "logs" / "ihp-sg13g2" / design / layout
    name = f"pnr-floorplan-{layout}"
    try:
        floorplan = logs / "2_1_floorplan.json"
        cells = metric(floorplan, "floorplan__design__instance__count__stdcell")
        macros = metric(floorplan, "floorplan__design__instance__count__macros")
        pins = metric(floorplan, "floorplan__design__io")
        core = metric(floorplan, "floorplan__design__core__area")
        utilization = metric(floorplan, "floorplan__design__instance__utilization")
        errors = sum(metric(logs / f"{step}.json", key)
                     for step, key in (("2_1_floorplan", "floorplan__flow__errors__count"),
                                       ("2_2_floorplan_macro", "flow__errors__count"),
                                       ("2_3_floorplan_tapcell", "flow__errors__count"),
                                       ("2_4_floorplan_pdn", "flow__errors__count")))
    except Missing as error:
        print(f"RESULT {name} FAIL {error}")
        return 1

    print(f"MEASURED {name} top {design}, cells {cells:.0f}, macros {macros:.0f}, pins {pins:.0f}")
    print(f"MEASURED {name} core area {core / 1e6:.3f} mm2, utilization {100 * utilization:.1f} %")
    if errors or cells == 0:
        print(f"RESULT {name} FAIL {errors:.0f} flow errors, {cells:.0f} cells")
        return 1
    print(f"RESULT {name} PASS synthesis and floorplan finished")
    return 0


if __name__ == "__main__":
    sys.exit(main())
