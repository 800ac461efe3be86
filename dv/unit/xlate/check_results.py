"""Fail when a results file is missing, empty or holds a failure."""

import sys
import xml.etree.ElementTree as ET

path = sys.argv[1]
try:
    root = ET.parse(path).getroot()
except (OSError, ET.ParseError) as error:
    sys.exit(f"{path}: no results ({error})")
cases = root.findall(".//testcase")
failed = [case.get("name") for case in cases
          if case.find("failure") is not None or case.find("error") is not None]
if not cases or failed:
    sys.exit(f"{path}: {len(failed)} of {len(cases)} tests failed: {', '.join(failed)}")
print(f"{path}: {len(cases)} tests passed")
